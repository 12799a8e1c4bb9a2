-- Capture ring, replay and LLR bank protocol at the smallest colliding size

const
  WORDS: 3;        -- ring words
  SPW: 2;          -- samples per word
  NBURST: 3;       -- bursts in the scenario
  WINLEN: 4;       -- window length in samples
  QDEPTH: 2;       -- window queue slots
  LEAD: 1;         -- replay lead-in ahead of the preamble
  HDR: 1;          -- samples from the preamble start to the end of the header
  MAXCW: 2;        -- codewords a header can name
  NBANK: 3;
  CHAN: 2;         -- replay to demapper samples in flight
  QTOK: 2;         -- token queue depth between bank units
  MAXWORD: 12;     -- absolute word counter bound

type
  burst_t: 0..NBURST-1;
  bcount_t: 0..NBURST;
  idx_t: 0..WINLEN-1;
  cnt_t: 0..WINLEN;
  wcount_t: 0..MAXWORD;
  slot_t: 0..SPW-1;
  bank_t: 0..NBANK-1;
  cw_t: 0..MAXCW;
  pos_t: -LEAD..WINLEN;

  tag_t: record
    valid: boolean;
    burst: burst_t;
    index: idx_t;
  end;

  acq_e: enum { A_WAIT, A_READ, A_DONE };
  rp_e: enum { R_WAIT, R_RUN, R_DONE };
  bank_e: enum { B_FREE, B_FILLING, B_FULL, B_DECODING, B_DECODED, B_DRAINING };
  owner_e: enum { O_NONE, O_LLR, O_LDP, O_OUT };
  item_e: enum { I_START, I_SAMPLE, I_ZERO, I_END };

  tok_e: enum { T_START, T_CW, T_END };
  tok_t: record
    kind: tok_e;
    burst: burst_t;
    bank: bank_t;
  end;

  item_t: record
    kind: item_e;
    burst: burst_t;
    index: idx_t;
  end;

  win_t: record
    opened: boolean;
    missed: boolean;
    arrived: cnt_t;      -- samples that arrived at the writer
    stored: cnt_t;       -- samples written to the ring
    buffered: cnt_t;     -- samples accepted into the word buffer
    cut: boolean;        -- storage stopped (overrun or burst done)
    overrun: boolean;
    first: wcount_t;     -- first ring word (absolute)
    acq: acq_e;
    acq_pos: cnt_t;
    detect: boolean;
    pre: 0..1;
    rp: rp_e;
    rp_pos: pos_t;
    skip: boolean;       -- replay START with no data beats
    dmp_count: cnt_t;
    dmp_done: boolean;   -- demapper has all it needs or saw END
    header: boolean;     -- header decoded
    codewords: cw_t;     -- codewords the demapper sends to the LLR unit
    truncated: boolean;
    status: boolean;
    stop: boolean;       -- burst done seen, END still to send
  end;

var
  ring: array [0..WORDS-1] of array [slot_t] of tag_t;
  win: array [burst_t] of win_t;
  next_open: bcount_t;
  writing: boolean;     -- a window is open at the writer
  cur: burst_t;         -- window being written
  buf: array [slot_t] of tag_t;
  buf_count: 0..SPW;
  buf_pending: boolean; -- a partial word waits for the ring at window close
  wr_word: wcount_t;
  release: wcount_t;
  chan: array [0..CHAN-1] of item_t;
  chan_count: 0..CHAN;
  done_valid: boolean;
  done_id: burst_t;
  replaying: boolean;
  rp_cur: burst_t;
  rp_next: bcount_t;    -- next burst to replay
  dmp_cur: bcount_t;    -- burst the demapper works on
  dmp_active: boolean;
  bank: array [bank_t] of bank_e;
  owner: array [bank_t] of owner_e;
  q1: array [0..QTOK-1] of tok_t;
  q1_count: 0..QTOK;
  q2: array [0..QTOK-1] of tok_t;
  q2_count: 0..QTOK;
  llr_cur: bcount_t;
  llr_phase: 0..2;
  fill_ptr: bank_t;
  dec_ptr: bank_t;
  drain_ptr: bank_t;
  drain_burst: burst_t;
  out_next: bcount_t;   -- next burst whose status record is due
  frames: array [burst_t] of cw_t;
  filled: array [burst_t] of cw_t;
  cw_pending: array [burst_t] of cw_t;
  idle: boolean;

-- Helpers

function wincount(): 0..NBURST;
var n: 0..NBURST;
begin
  n := 0;
  for b: burst_t do
    if win[b].opened & !win[b].status then n := n + 1; endif;
  endfor;
  return n;
end;

-- A sample is still needed until its burst's replay has passed it
function needed(t: tag_t): boolean;
begin
  if !t.valid then return false; endif;
  if win[t.burst].rp = R_DONE | win[t.burst].status then return false; endif;
  if win[t.burst].rp = R_RUN & t.index < win[t.burst].rp_pos then return false; endif;
  if win[t.burst].acq = A_DONE & !win[t.burst].detect then return false; endif;
  return true;
end;

-- Storage of a window has ended and every accepted sample is in the ring
function stored_final(b: burst_t): boolean;
begin
  return (win[b].arrived = WINLEN | win[b].cut) & !(writing & cur = b)
         & win[b].stored = win[b].buffered;
end;

-- The demapper's next item decides the header
function header_due(): boolean;
var it: item_t;
begin
  if chan_count = 0 then return false; endif;
  it := chan[0];
  if win[it.burst].skip | win[it.burst].header then return false; endif;
  switch it.kind
  case I_SAMPLE:
    return !win[it.burst].dmp_done & it.index >= win[it.burst].pre
           & win[it.burst].dmp_count + 1 = HDR;
  case I_END:
    return true;
  else
    return false;
  endswitch;
end;

function banks_in_use(): 0..NBANK;
var n: 0..NBANK;
begin
  n := 0;
  for k: bank_t do
    if bank[k] != B_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function codewords_in_flight(): -NBURST * MAXCW..NBURST * MAXCW;
var n: -NBURST * MAXCW..NBURST * MAXCW;
begin
  n := 0;
  for b: burst_t do
    n := n + filled[b] - frames[b];
  endfor;
  return n;
end;

procedure push(kind: item_e; b: burst_t; i: idx_t);
begin
  assert chan_count < CHAN "channel overflow";
  chan[chan_count].kind := kind;
  chan[chan_count].burst := b;
  chan[chan_count].index := i;
  chan_count := chan_count + 1;
end;

procedure push_tok(q: 1..2; kind: tok_e; b: burst_t; k: bank_t);
begin
  if q = 1 then
    assert q1_count < QTOK "token queue overflow";
    q1[q1_count].kind := kind;
    q1[q1_count].burst := b;
    if kind = T_CW then q1[q1_count].bank := k; else undefine q1[q1_count].bank; endif;
    q1_count := q1_count + 1;
  else
    assert q2_count < QTOK "token queue overflow";
    q2[q2_count].kind := kind;
    q2[q2_count].burst := b;
    if kind = T_CW then q2[q2_count].bank := k; else undefine q2[q2_count].bank; endif;
    q2_count := q2_count + 1;
  endif;
end;

procedure pop_tok(q: 1..2);
begin
  if q = 1 then
    for c: 0..QTOK-2 do q1[c] := q1[c + 1]; endfor;
    undefine q1[QTOK - 1];
    q1_count := q1_count - 1;
  else
    for c: 0..QTOK-2 do q2[c] := q2[c + 1]; endfor;
    undefine q2[QTOK - 1];
    q2_count := q2_count - 1;
  endif;
end;

procedure set_release(w: wcount_t);
begin
  if w > release then
    assert w <= wr_word "release passes the writer";
    release := w;
  endif;
end;

procedure end_replay(b: burst_t);
var last: wcount_t;
begin
  win[b].rp := R_DONE;
  replaying := false;
  rp_next := rp_next + 1;
  -- release the whole window, up to what is stored of it
  if writing & cur = b then
    win[b].cut := true;
    last := wr_word;
  else
    last := win[b].first + (win[b].stored + SPW - 1) / SPW;
  endif;
  set_release(last);
  push(I_END, b, 0);
end;

startstate
begin
  for w: 0..WORDS-1 do
    for s: slot_t do
      ring[w][s].valid := false;
      undefine ring[w][s].burst;
      undefine ring[w][s].index;
    endfor;
  endfor;
  for b: burst_t do
    win[b].opened := false;
    win[b].missed := false;
    win[b].arrived := 0;
    win[b].stored := 0;
    win[b].buffered := 0;
    win[b].cut := false;
    win[b].overrun := false;
    win[b].first := 0;
    win[b].acq := A_WAIT;
    win[b].acq_pos := 0;
    win[b].detect := false;
    win[b].pre := 0;
    win[b].rp := R_WAIT;
    win[b].rp_pos := 0;
    win[b].skip := false;
    win[b].dmp_count := 0;
    win[b].dmp_done := false;
    win[b].header := false;
    win[b].codewords := 0;
    win[b].truncated := false;
    win[b].status := false;
    win[b].stop := false;
    frames[b] := 0;
    filled[b] := 0;
    cw_pending[b] := 0;
  endfor;
  for s: slot_t do
    buf[s].valid := false;
    undefine buf[s].burst;
    undefine buf[s].index;
  endfor;
  for c: 0..CHAN-1 do
    undefine chan[c];
  endfor;
  next_open := 0;
  writing := false;
  undefine cur;
  buf_count := 0;
  buf_pending := false;
  wr_word := 0;
  release := 0;
  chan_count := 0;
  done_valid := false;
  undefine done_id;
  replaying := false;
  undefine rp_cur;
  rp_next := 0;
  dmp_cur := 0;
  dmp_active := false;
  for k: bank_t do
    bank[k] := B_FREE;
    owner[k] := O_NONE;
  endfor;
  fill_ptr := 0;
  dec_ptr := 0;
  drain_ptr := 0;
  undefine drain_burst;
  out_next := 0;
  idle := false;
  for c: 0..QTOK-1 do
    undefine q1[c];
    undefine q2[c];
  endfor;
  q1_count := 0;
  q2_count := 0;
  llr_cur := 0;
  llr_phase := 0;
end;

-- Control opens the next entry once a queue slot is reserved
ruleset skip: boolean do
  rule "open window"
    next_open < NBURST & wincount() < QDEPTH & !writing
  ==>
  var b: burst_t;
  begin
    b := next_open;
    win[b].opened := true;
    win[b].missed := skip;
    if skip then
      win[b].acq := A_DONE;
      win[b].cut := true;
    else
      writing := true;
      cur := b;
      -- a partial word of the previous window still waits, so this one starts after it
      if buf_pending then
        win[b].first := wr_word + 1;
      else
        win[b].first := wr_word;
      endif;
    endif;
    next_open := next_open + 1;
  end;
endruleset;

-- Window samples arrive in real time and never wait
rule "sample arrives"
  writing & win[cur].arrived < WINLEN
==>
var b: burst_t;
begin
  b := cur;
  if !win[b].cut then
    if buf_count < SPW & !buf_pending then
      buf[buf_count].valid := true;
      buf[buf_count].burst := b;
      buf[buf_count].index := win[b].arrived;
      buf_count := buf_count + 1;
      win[b].buffered := win[b].buffered + 1;
    else
      win[b].cut := true;
      win[b].overrun := true;
    endif;
  endif;
  win[b].arrived := win[b].arrived + 1;
  if win[b].arrived = WINLEN then
    writing := false;
    undefine cur;
    if buf_count > 0 then
      buf_pending := true;
    endif;
  endif;
end;

-- The writer writes whole words and never at or past release
rule "write word"
  (buf_count = SPW | buf_pending) & wr_word - release < WORDS & wr_word < MAXWORD
==>
var w: 0..WORDS-1;
var b: burst_t;
begin
  w := wr_word % WORDS;
  for s: slot_t do
    if needed(ring[w][s]) then
      error "stored sample overwritten before replay";
    endif;
    ring[w][s] := buf[s];
    if buf[s].valid then
      b := buf[s].burst;
      win[b].stored := win[b].stored + 1;
    endif;
    buf[s].valid := false;
    undefine buf[s].burst;
    undefine buf[s].index;
  endfor;
  buf_count := 0;
  buf_pending := false;
  wr_word := wr_word + 1;
end;

-- Acquisition reads its window in order, waiting for the writer
ruleset b: burst_t do
  rule "acquisition read"
    win[b].opened & !win[b].missed & win[b].acq != A_DONE & win[b].acq_pos < WINLEN
    & (win[b].acq_pos < win[b].stored | stored_final(b))
    & forall p: burst_t do p < b -> win[p].acq = A_DONE endforall
  ==>
  var i: cnt_t;
  var w: wcount_t;
  begin
    win[b].acq := A_READ;
    i := win[b].acq_pos;
    if i < win[b].stored then
      w := win[b].first + i / SPW;
      if w < release then error "acquisition reads a released word"; endif;
      if !(ring[w % WORDS][i % SPW].valid & ring[w % WORDS][i % SPW].burst = b
           & ring[w % WORDS][i % SPW].index = i) then
        error "acquisition reads a wrong sample";
      endif;
      win[b].acq_pos := i + 1;
    elsif stored_final(b) then
      -- past the stored end of a closed window: zeros
      win[b].acq_pos := i + 1;
    endif;
  end;

  ruleset found: boolean do
    ruleset pre: 0..1 do
      rule "acquisition result"
        win[b].acq = A_READ & win[b].acq_pos = WINLEN
      ==>
      begin
        win[b].acq := A_DONE;
        win[b].detect := found;
        if found then
          win[b].pre := pre;
        endif;
      end;
    endruleset;
  endruleset;
endruleset;

-- Replay starts in burst order after the previous burst ended
rule "replay start"
  !replaying & rp_next < NBURST & win[rp_next].opened & win[rp_next].acq = A_DONE
  & chan_count + 2 <= CHAN
==>
var b: burst_t;
var start: 0..WINLEN;
begin
  b := rp_next;
  push(I_START, b, 0);
  -- START is skipped when no data beat can follow
  win[b].skip := win[b].missed | !win[b].detect | win[b].pre - LEAD >= win[b].stored;
  if win[b].skip then
    win[b].rp := R_RUN;
    end_replay(b);
  else
    replaying := true;
    rp_cur := b;
    win[b].rp := R_RUN;
    win[b].rp_pos := win[b].pre - LEAD;
    if win[b].rp_pos < 0 then start := 0; else start := win[b].rp_pos; endif;
    set_release(win[b].first + start / SPW);
  endif;
end;

rule "replay sample"
  replaying & chan_count < CHAN
==>
var b: burst_t;
var i: pos_t;
var w: wcount_t;
begin
  b := rp_cur;
  i := win[b].rp_pos;
  if win[b].stop then
    end_replay(b);
  elsif i < 0 then
    push(I_ZERO, b, 0);
    win[b].rp_pos := i + 1;
  elsif i < win[b].stored then
    w := win[b].first + i / SPW;
    if w < release then error "replay reads a released word"; endif;
    if !(ring[w % WORDS][i % SPW].valid & ring[w % WORDS][i % SPW].burst = b
         & ring[w % WORDS][i % SPW].index = i) then
      error "replay reads a wrong sample";
    endif;
    push(I_SAMPLE, b, i);
    win[b].rp_pos := i + 1;
    -- the word is read once, so it is released after its last sample
    if i % SPW = SPW - 1 then
      set_release(w + 1);
    endif;
  elsif stored_final(b) then
    -- stored samples ran out
    end_replay(b);
  endif;
end;

-- Burst done from the demapper
-- Burst done is always accepted; the replay stops at once and sends END when the link has room
rule "burst done"
  done_valid
==>
var b: burst_t;
begin
  b := done_id;
  done_valid := false;
  undefine done_id;
  if replaying & rp_cur = b then
    win[b].stop := true;
    if writing & cur = b then
      win[b].cut := true;
    endif;
  endif;
end;

-- Demapper
-- The header names up to MAXCW codewords, or none for an empty entry or a QPSK
-- entry in a PM burst. Such a burst is aborted with burst done and sends no LLRs.
ruleset named: cw_t do
  rule "demapper takes"
    chan_count > 0 & !done_valid & (named = 0 | header_due())
  ==>
  var it: item_t;
  var b: burst_t;
  var decide: boolean;
  begin
    decide := header_due();
    it := chan[0];
    for c: 0..CHAN-2 do
      chan[c] := chan[c + 1];
    endfor;
    undefine chan[CHAN - 1];
    chan_count := chan_count - 1;
    b := it.burst;
    switch it.kind
    case I_START:
      if dmp_active then error "START inside a burst"; endif;
      if b != dmp_cur then error "bursts out of order"; endif;
      dmp_active := true;

    case I_ZERO:
      if !dmp_active | b != dmp_cur then error "sample outside its burst"; endif;
      if win[b].skip then error "data after a skipped START"; endif;

    case I_SAMPLE:
      if !dmp_active | b != dmp_cur then error "sample outside its burst"; endif;
      if win[b].skip then error "data after a skipped START"; endif;
      if !win[b].dmp_done & it.index >= win[b].pre then
        if it.index != win[b].pre + win[b].dmp_count then error "sample skipped or repeated"; endif;
        win[b].dmp_count := win[b].dmp_count + 1;
        if decide then
          win[b].header := true;
          win[b].codewords := named;
        endif;
        if win[b].header & win[b].dmp_count = HDR + win[b].codewords then
          win[b].dmp_done := true;
          done_valid := true;
          done_id := b;
        endif;
      endif;

    case I_END:
      if !dmp_active | b != dmp_cur then error "END outside its burst"; endif;

      -- END first: the header is decoded from what arrived, and burst done
      -- still follows, which the ring must ignore
      if !win[b].skip & !win[b].dmp_done then
        if win[b].rp_pos < win[b].stored then error "burst ended before its stored samples"; endif;
        win[b].truncated := true;
        if decide then
          win[b].header := true;
          win[b].codewords := named;
        endif;
        done_valid := true;
        done_id := b;
      endif;

      win[b].dmp_done := true;
      dmp_active := false;
      dmp_cur := dmp_cur + 1;
      cw_pending[b] := win[b].codewords;
    endswitch;
  end;
endruleset;

-- LLR unit: bursts in order, START, each codeword into a bank, END
rule "llr token"
  llr_cur < dmp_cur & q1_count < QTOK
==>
var b: burst_t;
begin
  b := llr_cur;
  switch llr_phase
  case 0:
    push_tok(1, T_START, b, 0);
    if cw_pending[b] > 0 then llr_phase := 1; else llr_phase := 2; endif;
  case 1:
    if bank[fill_ptr] = B_FREE then
      if owner[fill_ptr] != O_NONE then error "bank filled while owned"; endif;
      bank[fill_ptr] := B_FULL;
      owner[fill_ptr] := O_LDP;
      push_tok(1, T_CW, b, fill_ptr);
      fill_ptr := (fill_ptr + 1) % NBANK;
      filled[b] := filled[b] + 1;
      cw_pending[b] := cw_pending[b] - 1;
      if cw_pending[b] = 0 then llr_phase := 2; endif;
    endif;
  case 2:
    push_tok(1, T_END, b, 0);
    llr_phase := 0;
    llr_cur := llr_cur + 1;
  endswitch;
end;

-- Decoder passes descriptors through and decodes banks in place
rule "decoder token"
  q1_count > 0 & q2_count < QTOK
==>
var t: tok_t;
begin
  t := q1[0];
  pop_tok(1);
  if t.kind = T_CW then
    if t.bank != dec_ptr then error "decoder takes a bank out of order"; endif;
    if owner[t.bank] != O_LDP | bank[t.bank] != B_FULL then error "decoder without ownership"; endif;
    bank[t.bank] := B_DECODED;
    owner[t.bank] := O_OUT;
    dec_ptr := (dec_ptr + 1) % NBANK;
  endif;
  push_tok(2, t.kind, t.burst, t.bank);
end;

-- Output unit drains frames and writes one status record per burst
rule "output token"
  q2_count > 0 & bank[drain_ptr] != B_DRAINING
==>
var t: tok_t;
var b: burst_t;
begin
  t := q2[0];
  pop_tok(2);
  b := t.burst;
  if b != out_next then error "record out of burst order"; endif;
  switch t.kind
  case T_START:
  case T_CW:
    if t.bank != drain_ptr then error "drain out of order"; endif;
    if owner[t.bank] != O_OUT | bank[t.bank] != B_DECODED then error "drain without ownership"; endif;
    bank[t.bank] := B_DRAINING;
    drain_burst := b;
  case T_END:
    if frames[b] != win[b].codewords then error "frame count wrong"; endif;
    if (!win[b].detect | win[b].missed | win[b].skip) & frames[b] != 0 then
      error "frames for a burst not decoded";
    endif;
    win[b].status := true;
    out_next := out_next + 1;
  endswitch;
end;

rule "output frees bank"
  bank[drain_ptr] = B_DRAINING
==>
begin
  if owner[drain_ptr] != O_OUT then error "drain without ownership"; endif;
  frames[drain_burst] := frames[drain_burst] + 1;
  undefine drain_burst;
  bank[drain_ptr] := B_FREE;
  owner[drain_ptr] := O_NONE;
  drain_ptr := (drain_ptr + 1) % NBANK;
end;

-- The finished scenario idles, so the stuttering deadlock check stays on
rule "scenario complete"
  out_next = NBURST
==>
begin
  idle := !idle;
end;

liveness "every burst gets its status record"
  out_next = NBURST;

invariant "every bank has one owner when in use"
  forall k: bank_t do (bank[k] = B_FREE) = (owner[k] = O_NONE) endforall;

invariant "release never passes the writer"
  release <= wr_word;

invariant "ring never holds more than it can"
  wr_word - release <= WORDS;

invariant "banks in use match the codewords in flight"
  banks_in_use() = codewords_in_flight();

invariant "a burst takes no more banks than its codewords"
  forall b: burst_t do filled[b] <= win[b].codewords endforall;

invariant "every bank is free at the end"
  out_next = NBURST -> banks_in_use() = 0;

invariant "the window of an ended burst is released"
  forall b: burst_t do
    win[b].rp = R_DONE & !win[b].missed
    -> release >= win[b].first + (win[b].stored + SPW - 1) / SPW
  endforall;

-- Cases the scenario must reach
cover "a burst aborted at its header gets its status record"
  exists b: burst_t do
    win[b].status & win[b].header & win[b].codewords = 0 & !win[b].truncated
  endexists;

cover "a burst whose header arrived incomplete gets no frames"
  exists b: burst_t do
    win[b].status & win[b].header & win[b].codewords = 0 & win[b].truncated
  endexists;

cover "a burst gets two frames"
  exists b: burst_t do win[b].status & frames[b] = 2 endexists;

cover "a detected burst is skipped at replay"
  exists b: burst_t do win[b].skip & win[b].detect & !win[b].missed endexists;

cover "burst done for an ended burst while the next one replays"
  done_valid & replaying & rp_cur != done_id;

cover "every bank in use"
  banks_in_use() = NBANK;
