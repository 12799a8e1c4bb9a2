-- Decoder read-to-write pipeline, cycle by cycle, over every small code

const
  M: 2;            -- words per column (lifting / 64)
  COLS: 3;
  LAYERS: 3;
  MAXDEG: 2;
  LAT: 2;          -- clocks from a sub-block's last read to its first write
  ITERS: 2;
  QW: 8;           -- writes in flight at most

type
  col_t: 0..COLS-1;
  word_t: 0..COLS*M-1;
  sub_t: 0..M-1;
  layer_t: 0..LAYERS-1;
  deg_t: 1..MAXDEG;
  edge_t: 0..MAXDEG-1;
  count_t: 0..LAYERS*M*ITERS;

  write_t: record
    word: word_t;
    armed: boolean;      -- the sub-block's last read has issued
    wait: 0..LAT+MAXDEG;
  end;

var
  -- code table, chosen at start
  deg: array [layer_t] of deg_t;
  col: array [layer_t] of array [edge_t] of col_t;
  rot: array [layer_t] of array [edge_t] of sub_t;

  -- read side
  iter: 0..ITERS;
  layer: layer_t;
  sub: sub_t;
  edge: 0..MAXDEG;

  -- writes in flight, oldest first
  wq: array [0..QW-1] of write_t;
  wq_count: 0..QW;

  -- scoreboard of the sequential schedule
  reads: array [word_t] of count_t;
  writes: array [word_t] of count_t;
  stalls: 0..255;
  idle: boolean;

function word_of(l: layer_t; b: sub_t; e: edge_t): word_t;
begin
  return col[l][e] * M + (b + rot[l][e]) % M;
end;

function in_flight(w: word_t): boolean;
begin
  for q: 0..QW-1 do
    if q < wq_count then
      if wq[q].word = w then return true; endif;
    endif;
  endfor;
  return false;
end;

ruleset d0: deg_t; d1: deg_t; d2: deg_t;
        c00: col_t; c01: col_t; c10: col_t; c11: col_t; c20: col_t; c21: col_t;
        r00: sub_t; r01: sub_t; r10: sub_t; r11: sub_t; r20: sub_t; r21: sub_t do
  startstate "code"
  begin
    deg[0] := d0; deg[1] := d1; deg[2] := d2;
    col[0][0] := c00; col[0][1] := c01;
    col[1][0] := c10; col[1][1] := c11;
    col[2][0] := c20; col[2][1] := c21;
    rot[0][0] := r00; rot[0][1] := r01;
    rot[1][0] := r10; rot[1][1] := r11;
    rot[2][0] := r20; rot[2][1] := r21;
    -- unused edges are idle
    for l: layer_t do
      for e: edge_t do
        if e >= deg[l] then
          undefine col[l][e];
          undefine rot[l][e];
        endif;
      endfor;
    endfor;
    iter := 0;
    layer := 0;
    sub := 0;
    edge := 0;
    for q: 0..QW-1 do undefine wq[q]; endfor;
    wq_count := 0;
    for w: word_t do
      reads[w] := 0;
      writes[w] := 0;
    endfor;
    stalls := 0;
    idle := false;
    -- a layer that names one column twice is not a legal code
    for l: layer_t do
      if deg[l] = 2 then
        if col[l][0] = col[l][1] then iter := ITERS; endif;
      endif;
    endfor;
  end;
endruleset;

-- One clock: at most one write retires and at most one read issues
rule "clock"
  iter < ITERS | wq_count > 0
==>
var w: word_t;
var issued: boolean;
begin
  -- write port: the oldest write retires once its wait is over
  if wq_count > 0 then
    if wq[0].armed & wq[0].wait = 0 then
      writes[wq[0].word] := writes[wq[0].word] + 1;
      for q: 0..QW-2 do wq[q] := wq[q + 1]; endfor;
      undefine wq[QW - 1];
      wq_count := wq_count - 1;
    endif;
  endif;
  for q: 0..QW-1 do
    if q < wq_count then
      if wq[q].armed & wq[q].wait > 0 then wq[q].wait := wq[q].wait - 1; endif;
    endif;
  endfor;

  -- read port: stall while any write to the word is in flight, from any layer
  issued := false;
  if iter < ITERS then
    w := word_of(layer, sub, edge);
    if in_flight(w) then
      if stalls < 255 then stalls := stalls + 1; endif;
    else
      if writes[w] != reads[w] then
        error "read sees a stale posterior";
      endif;
      reads[w] := reads[w] + 1;
      assert wq_count < QW "write queue overflow";
      wq[wq_count].word := w;
      wq[wq_count].armed := false;
      wq[wq_count].wait := 0;
      wq_count := wq_count + 1;
      issued := true;
      -- writes start the pipeline latency after the sub-block's last read
      if edge + 1 = deg[layer] then
        for q: 0..QW-1 do
          if q < wq_count then
            if !wq[q].armed then
              wq[q].armed := true;
              wq[q].wait := LAT;
            endif;
          endif;
        endfor;
      endif;
    endif;
  endif;

  if issued then
    if edge + 1 < deg[layer] then
      edge := edge + 1;
    else
      edge := 0;
      if sub + 1 < M then
        sub := sub + 1;
      else
        sub := 0;
        if layer + 1 < LAYERS then
          layer := layer + 1;
        else
          layer := 0;
          iter := iter + 1;
        endif;
      endif;
    endif;
  endif;
end;

-- The finished pipeline idles, so the stuttering deadlock check stays on
rule "finished"
  iter = ITERS & wq_count = 0
==>
begin
  idle := !idle;
end;

liveness "the decode finishes"
  iter = ITERS & wq_count = 0;

invariant "no write is lost"
  iter = ITERS & wq_count = 0 ->
    forall w: word_t do reads[w] = writes[w] endforall;
