Formal proofs
=============

The four correctness invariants of the block are proved with SymbiYosys at
small sizes. Each proof has a harness under ``formal/<name>/`` that
instantiates one unit (or one part of a unit), drives its inputs from small
environment models written from the interface specification, and checks the
invariant with immediate assertions. Yosys reads the RTL through its built-in
SystemVerilog front end, so the harnesses reach into the design by
hierarchical names where a proof needs internal state. ``make formal`` runs
every proof listed below and every planted fault of ``formal/faults/faults.tsv``
(see Deliberate test faults). It fails when a proof fails, errors or ends
undecided, and when a planted fault does not make its proof fail.

Every property also exists as concurrent SVA in a bound checker, so the unit
and top-level tests check it in simulation (see Simulation counterparts).

Results
-------

Times are wall-clock times of one ``make formal JOBS=4`` run on an 8-core
machine shared with other work (load average 34 to 44 throughout, with
another full formal run among that work), so four tasks ran side by side and
each ran far slower than it would on an idle core. The whole target, covers
and the ten planted faults included, took 677 seconds (1,651 seconds of CPU
time). ``make formal`` runs as many tasks at once as the machine has cores
and starts the longest ones first, so on the 8-core CI machine it takes about
as long as the longest task, the output order proof (481 seconds under this
load).

.. list-table::
   :header-rows: 1
   :widths: 22 12 26 12 14 7 7

   * - Property
     - Unit
     - Sizes
     - Engine
     - Depth
     - Time
     - Result
   * - At most eight AWs outstanding (``dma_axi``)
     - ``bdg_dma``
     - full DMA, records of 1 to 12 beats, rings of 256 and 128 bytes
     - smtbmc (yices)
     - unbounded (4-step induction)
     - 2 s
     - proved
   * - ``wlast`` on the last beat of every burst and on no other, W only after
       its AW (``dma_wlast``)
     - ``bdg_dma_wdata``
     - bursts of 1 to 16 beats, up to eight waiting
     - smtbmc (yices)
     - unbounded (3-step induction)
     - 280 s
     - proved
   * - The DMA never passes the host's tail (``dma_tail``)
     - ``bdg_dma``
     - full DMA, records of 1 to 3 beats, frame ring 64 bytes at 0x0FE0
       (crosses a 4 KB boundary), status ring 48 bytes
     - abc bmc3
     - 22 clocks
     - 417 s
     - no failure within the bound
   * - Each LLR bank has exactly one owner (``llr_owner``)
     - ``bdg_llr``
     - three banks, up to three codewords of up to three column blocks
     - abc pdr
     - unbounded
     - 22 s
     - proved
   * - Frames leave in burst order with exact counts (``out_order``)
     - ``bdg_out``
     - up to three CW tokens per burst, one to four information words, one
       combiner report per burst at most two bursts ahead, with or without
       the combiner words, in a report queue of four
     - abc bmc3
     - 27 clocks
     - 481 s
     - no failure within the bound
   * - No ring sample is overwritten before it is replayed, and none is
       replayed twice within a burst (``cap_replay``)
     - ``bdg_cap``
     - ``RING_SAMPLES`` = 8, ``QUEUE_DEPTH`` = 2, ``WINDOW_LEN_W`` = 5,
       windows of up to 16 samples (two laps of the ring), one watched
       sample for the acquisition reads
     - abc bmc3
     - 18 clocks, 16 for the exact reads (``reads``)
     - 376 s, 112 s
     - no failure within the bound

Every proof also has a cover task in the target (``<name>/cover``, smtbmc
with yices), so that no result rests on assumptions that rule everything
out. A cover task fails when one of its cover statements is not reached. The
covers and the clock at which each was first reached:

.. list-table::
   :header-rows: 1

   * - Proof
     - Reached
     - Time
   * - ``dma_axi``
     - three bursts outstanding with a fourth AW waiting (25)
     - 73 s
   * - ``dma_wlast``
     - the last beat of a 4-beat burst with three bursts waiting (7), a last
       beat taken with the output FIFO full (7)
     - 2 s
   * - ``dma_tail``
     - a record waiting for the tail (12), a record that wraps round the
       end of the frame ring (14), a fit check with the tail ahead of the
       issue pointer (20)
     - 103 s
   * - ``llr_owner``
     - one bank with each owner while the third fills (12), a bank decoded
       and waiting for the output unit (12), the output unit freeing bank 2
       (16), two banks with the output unit and one with the decoder (23)
     - 13 s
   * - ``out_order``
     - a five-beat status record with the combiner words (10), the status
       record of the second burst (14), a status record counting one frame
       (21)
     - 86 s
   * - ``cap_replay``
     - an empty window ended in the clock of the next ``sow`` (3), a
       detected burst sent with ``skip`` because its start lies past the
       stored samples (7), an overrun (9), a read request taken while the
       previous one still returns samples (10), the watched sample read as
       zero because its window ended before it came (10), the watched sample
       read back as stored (11), the watched sample read as zero after it
       was dropped (14), the writer writing the third word of the window
       being replayed, one lap past a word that the replay has already read
       (14), the fourth sample of a window replayed (15)
     - 70 s

No proof has found a fault in the RTL so far.

Deliberate test faults
----------------------

To show that the assertions can fail, one-line faults are planted in the RTL
and each proof is run against them. These are deliberate test faults. They
are kept in ``formal/faults/faults.tsv`` as old text and new text, and
``formal/faults/run.py`` applies each one to a copy of its file under
``build/formal/faults/``, points a copy of the proof's ``.sby`` file at it and
runs the task named in the table, which must end in FAIL. A fault counts as
caught only when an assertion fails; an error, a pass or an undecided run
fails the target.

The bounded proofs and ``llr_owner`` (abc pdr gives a trace from reset) run
their faults as they are. A failed induction step alone does not show a real
trace, so the faults of the two induction proofs run against bounded tasks of
the same harness from reset: ``dma_axi/bmc`` and ``dma_wlast/bmc`` with the
full environment (12 and 13 clocks), and ``dma_axi/silent`` (66 clocks, see
DMA AXI rules). These tasks are there for the faults only, since the
induction covers them.

.. list-table::
   :header-rows: 1
   :widths: 14 16 34 36

   * - Fault (task)
     - File
     - Old text, new text
     - Seen
   * - ``dma_tail_slot`` (``dma_tail/bmc``)
     - ``bdg_dma_issue.sv``
     - ``size_slot_q[r] <= size_q[r] - SLOT_BYTES;`` to
       ``size_slot_q[r] <= size_q[r];``
     - a record taken that does not fit in front of the tail, clock 5
   * - ``dma_tail_ahead_slot`` (``dma_tail/bmc``)
     - ``bdg_dma_issue.sv``
     - ``free_space <= to_tail - {1'b0, SLOT_BYTES};`` to
       ``free_space <= to_tail;``
     - a frame record taken into the slot that must stay empty in front of
       a tail ahead of the issue pointer, clock 21
   * - ``dma_axi_limit`` (``dma_axi/silent``)
     - ``bdg_dma_issue.sv``
     - ``&& !outstanding_full`` dropped from ``can_issue``
     - a ninth AW while eight bursts are outstanding, clock 64
   * - ``dma_axi_rewind_busy`` (``dma_axi/bmc``)
     - ``bdg_dma.sv``
     - ``... && !awvalid && wdata_idle;`` to ``... && !awvalid;`` in
       ``rewind_now``
     - the write data path moved while busy, clock 10
   * - ``dma_wlast_count`` (``dma_wlast/bmc``)
     - ``bdg_dma_wdata.sv``
     - ``(queue_len == 5'd1)`` to ``(queue_len == 5'd2)`` in ``read_last``
     - ``wlast`` on a wrong beat, clock 4
   * - ``llr_owner_fill`` (``llr_owner/prove``)
     - ``bdg_llr_banks.sv``
     - ``(state_of(state, fill_ptr) == BANK_FREE)`` to
       ``(state_of(state, fill_ptr) != BANK_DECODING)`` in ``fill_free``
     - the bank state disagrees with the owner tracked at the boundary,
       clock 25 (abc pdr's trace differs from run to run)
   * - ``out_order_count`` (``out_order/bmc``)
     - ``bdg_out.sv``
     - ``frames_count <= frames_count + 1'b1;`` to
       ``frames_count <= frames_count;``
     - a status record with the wrong frame count, clock 21
   * - ``cap_replay_full`` (``cap_replay/bmc``)
     - ``bdg_cap_writer.sv``
     - ``word_free = !word_distance[WORD_W-1];`` to ``word_free = 1'b1;``
     - a write a lap or more past the replay's next word, clock 10
   * - ``cap_replay_short`` (``cap_replay/reads``)
     - ``bdg_cap_writer.sv``
     - ``write_count <= (LANE_W + 1)'(asm_lane);`` to
       ``write_count <= {1'b0, asm_lane - 2'd1};``
     - the last stored sample of a window read back as zero, clock 11
   * - ``cap_replay_release`` (``cap_replay/bmc``)
     - ``bdg_cap.sv``
     - ``replay_read_next <= replay_ram_word + WORD_W'(1);`` to
       ``replay_read_next <= replay_ram_word + WORD_W'(2);``
     - the release word one word past the replay's next word, clock 12

The last fault shortens the stored length of a window that ends in a partly
filled word, so its last sample reads as zero and is never replayed. The
replay check cannot see it, because the replay stops at the stored end, and
it is caught only by the exact check of the watched read (see Capture ring).
The simulation checker catches it too (``read_sample_kept`` fails in
``cap_random`` and ``cap_touch``, run by hand on a copy).

The fault ``cap_replay_release`` releases the word after the replay's next
word as soon as the replay reads a word, so the writer may overwrite a word
that the replay has not read yet. The release check of ``cap_replay``
catches it as soon as the release word moves after the replay's first read
(clock 12). A wrong beat would come only once the writer has filled that word
with samples one lap on and the replay has read it, past the bound of 18
clocks, and a bounded run with the beat check alone does not fail. Run by hand on a copy, the fault also fails
every capture unit test in the simulator (``a_release_replay`` and
``a_replay_in_region`` of ``bdg_cap_chk``, and in ``cap_long_overrun`` also
``replay_sample_kept``).

The proofs
----------

Every harness holds reset in the first clock and leaves ``rst_n`` free after
it, so resets in mid-traffic are part of every proof. Every source holds a
transfer and its fields until it is taken.

DMA tail
~~~~~~~~

The environment of the DMA (``formal/common/dma_env_fv.sv``) has three parts:

* a record source that sends whole records of 1 to 3 beats to either ring
  and may be cut short by the receive reset;
* a host that keeps each tail at 0 in reset and in the clock after it, then
  moves it forward only and never past the head (bits 3 to 0 of the tail and
  the base are free, because the DMA must ignore them);
* an AXI slave whose ``awready`` and ``wready`` are free, and which holds
  each response with its ``bresp`` until it is taken. It may answer a burst
  as soon as its AW has gone, before its data, which covers every legal
  slave.

``rst_n``, ``rx_rst_n``, ``enable``, ``reset_req`` and the responses (OKAY,
EXOKAY, SLVERR and DECERR) are free on every clock. The rings are fixed and
small, so that a record soon waits for the tail and the issue pointer soon
wraps. The frame ring is 64 bytes at 0x0FE0, so its bursts also split at the
4 KB boundary, and the status ring is 48 bytes, so a 3-beat record fills it.

The fit check has two branches, one for a tail behind the issue pointer and
one for a tail ahead of it, and the second is taken only after the issue
pointer has wrapped while the tail has not. That takes three records, for
example in the frame ring: a 2-beat record at 0 is written and answered, the
host moves the tail to 16, a second 2-beat record wraps the issue pointer to
0, and a third record is checked against the tail at 16, which leaves no room
for it. Because the slave may answer a burst as soon as its AW has gone, the
head moves early enough for that check to come at clock 20 and the
record's decision at clock 21, inside the bound of 22 clocks. With the
earlier slave, which answered only after the data, the first such check
came after the earlier bound of 21 clocks, so a fault in that branch
passed.

The harness checks that a record is taken only when it fits in front of the
current tail (``(tail - issue - 16) mod size``), that issue and head stay
inside their rings on 16-byte boundaries, that the head never passes the
issue pointer, and, at the AW port, that every burst lies inside one ring,
past the bytes the host has not read and short of the slot before the tail.

The retain buffer RAM is replaced by a model whose read data is free on every
read (``formal/common/bdg_ram_1r1w_free.sv``), since the proof is about
pointers and not data.

The harness also holds the invariants an induction proof needs (the response
queue holds record ends in ring order between the head and the issue pointer,
the burst cursor of the record being issued, the buffer counters against the
record slots, and the record source against the DMA's intake). The ``prove``
task of ``formal/dma_tail/dma_tail.sby`` runs that induction (with the fit
pipeline against the tail of two and three clocks back as well), but its step
gave no answer within 10 minutes with yices, nor an earlier set at a depth of
6 within 8 minutes with boolector, so it is not part of ``make formal`` and
the result above is bounded. The helpers are compiled only for that task
(``INDUCTION_HELPERS``). These attempts were made with the earlier slave,
which answered only after the data, and the helpers have not been checked
against the present one.

DMA AXI rules
~~~~~~~~~~~~~

``dma_axi`` uses the same environment with records of up to 12 beats and
larger rings. The bound of eight holds by 4-step induction. The harness also
checks that the write data path is moved (on a DMA reset or a dropped record)
only while it is idle.

A failed induction step does not show a trace, so the harness has a second
configuration for the fault of the outstanding limit (``dma_axi/silent``). In
it the slave takes every AW and W beat at once and never answers, nothing is
reset or halted, and the source offers 1-beat frame records back to back. The
issuer takes about seven clocks per record, so nine bursts need more than 60
clocks, which a bounded run of the full environment cannot reach in the
target's time (an earlier run found no failure in 50 clocks with the limit
removed). With its
inputs fixed, the silent run reaches clock 64 in about two minutes, where
the ninth AW comes with the limit removed. The silent run is not part of
the proof, which the induction carries, and it runs only for that fault.

``dma_wlast`` proves the W side on ``bdg_dma_wdata`` alone. Its inputs may
issue a burst of 1 to 16 beats whenever fewer than eight bursts are waiting
for their data, and move the read pointer only while the path is idle. The
read data and ``wready`` are free. Both input rules hold in the whole DMA:
the first follows from ``dma_axi`` together with the slave answering only
after the data, and the second is checked in ``dma_axi``. The harness keeps
the AW lengths in order and checks ``wlast`` against the beat count of every
W beat. For the induction it walks the beats in the output FIFO and the one
in flight, oldest first, and checks that their last flags, the burst being
read and the queued lengths line up with the AW lengths (compiled only for
the ``prove`` task, ``INDUCTION_HELPERS``).

LLR banks
~~~~~~~~~

The harness drives ``bdg_llr`` with a link source that sends START, any
number of LLRs and END (early END makes the unit pad, so codewords fill in a
few clocks), with ``skip`` free, up to three codewords of one to three column
blocks and ``lift_m`` of 1 or 2. The decoder takes a token only while it holds
no bank and releases exactly the bank it holds, and the output unit releases
the banks the decoder released, in that order. Both ports may raise read and
write requests on any clock, also while they own no bank, because the unit
must then ignore them. The owner of each bank is tracked from the unit
boundary alone: the CW token gives it to the decoder, the decoder's release
to the output unit, and the output unit's release back to the LLR unit.

The proof checks that tokens and releases always name a bank of the right
owner, that the bank state inside the unit names exactly that owner, that the
output unit's port reaches exactly the bank it drains, that the filler writes
only a bank it owns, and that every RAM read and write of a bank comes from
its owner. The bank RAMs are replaced by the free-data model.

Output order and counts
~~~~~~~~~~~~~~~~~~~~~~~

The token source sends bursts of START, n CW tokens (n from 0 to 3, with
codeword indices 0 to n - 1) and END, with a free codeword count in the
modcod entry and one to four information words per codeword (``lift_m`` = 1).
The ``truncated``, ``iterations`` and ``parity_ok`` fields of every CW token,
the bank data, release ready and record ready are free. The other descriptor
fields and the configuration are zero, since the unit only copies them into
records. A monitor on the record stream checks the framing of every record
(``first``, ``last`` and ``beats``), that the frame records of a burst come
in codeword order with the burst's id, its codeword count and their length
(2 + ceil(k / 128) beats), and that each burst ends with one status record
of 4 beats with its id and a frame count of exactly n. The derandomizer is
replaced by a model whose bits and end of setup are free
(``formal/common/bdg_out_derand_free.sv``), which covers the real unit.

Capture ring
~~~~~~~~~~~~

Control sends START descriptors with burst ids counting up and a free
``skip``. The front end follows the window tag rules of the front end's
specification:

* ``sow`` opens the oldest waiting window, at least one clock after its
  descriptor was taken, and up to 15 more samples follow, gaps and all;
* the window closes with ``eow`` (with a free ``cut``) or with the next
  window's ``sow``, and in the clock of an ``eow`` a sample is either the
  next ``sow`` or outside every window;
* an ``eow`` while no window is open ends the oldest waiting window empty,
  and the next window's ``sow`` may come in the same clock;
* ``valid`` samples with ``in_win`` low come at any time outside a window.

Every window sample carries a tag made of its window number and its index,
never zero, and samples outside a window carry a value that is not a tag.
Window numbers have 8 bits and count on through resets, so a sample left in
the RAM from before a reset never matches a later tag.

Acquisition takes one job at a time and may have up to four read requests in
flight, each of one to seven samples from any start from 0 to 15. It returns
its result once its reads are done, with a free detection and a free
preamble index from 0 to 31. The replay sink, the descriptor sink and burst
done (with any burst id) are free. The real RAM model is used, two words of
four samples, so the writer laps the ring within a few windows.

The ring runs with ``WINDOW_LEN_W`` = 5, so sample indices and stored
lengths have 5 bits and the preamble index is kept below 32. A window of 16
samples is two laps of the ring, and it can be stored whole only when the
release word follows the replay's reads (see Release in the capture ring's
specification). A cover shows that this path is reached. In it the replay
starts in the window's first word, so the release word stays there at START,
and the writer still writes the window's third word (a whole lap on) while
the burst replays (clock 14). Every beat that the replay then sends is still
checked against its tag.

The harness checks that every replay beat is the tag of the next index of the
burst's own window, starting at the preamble index minus ``REPLAY_LEAD``, or
zero before the window start, so a sample overwritten before its replay or
sent twice shows up at once. Because such a beat comes only some clocks
after the fault that causes it, the harness also checks the release itself.
While the replay runs, its next word is its pending RAM read, or else the
word of its reader's next index (the window's first word during the
lead-in). The release word must never pass that word, and no word the writer
writes may lie a lap or more past it. It also checks that every acquisition
read is the sample asked for or zero, in request order, with ``rd_last`` on
the last sample of each request.

Zero is a legal read only past a window's stored end, so the reads are also
checked exactly on one watched sample. Its window number and index (0 to 31,
which covers every index a request can reach) are free inputs held for the
whole run, so the proof covers every sample of every window. The harness
follows that sample from the window stream and the overrun events: whether
it came, whether its window ended or overran before it came, and whether it
or an earlier sample of its window was dropped. The ring reports each dropped sample on
``evt.overrun`` two clocks after it came in (its input register, then the
writer's event register), and after a window's first drop every later sample
of it is dropped too. A read of the watched sample must then be its tag while
it is stored and zero once it was dropped or can no longer come, and it must
not be returned at all while neither is known (the ring must wait). A
stored sample read back wrong, zero included, fails at once.

The exact read check makes the model harder, so it runs as its own task,
``cap_replay/reads``, bounded at 16 clocks, and ``cap_replay/bmc`` (18
clocks) leaves the watched sample out. The first watched reads come at
clocks 10 and 11 (see the covers), so the bound holds the reads of the first
one or two jobs only.

Assumptions
-----------

These are all the rules the environments place on the inputs beyond the
sizes above. Each is a rule of the interface specification, except where
the last column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Proof
     - Assumption
     - Reason
   * - all
     - reset in the first clock, every transfer held until it is taken
     - specification
   * - DMA
     - tail 0 during and one clock after ``rst_n``, forward only, never past
       the head
     - specification
   * - DMA
     - base and size fixed
     - specification (changed only while idle), and small sizes
   * - DMA
     - records are whole (1 to 3 or 12 beats) unless cut by the receive
       reset
     - specification, and small sizes
   * - DMA
     - a response only for a burst whose AW has gone
     - looser than AXI4, which also waits for the last W beat
   * - ``dma_axi/silent``
     - no resets, halts or responses, the bus always ready, 1-beat frame
       records back to back, base and tail bits fixed
     - a single run from reset for the fault of the outstanding limit, not
       part of the proof
   * - ``dma_wlast``
     - an AW only while fewer than eight bursts wait for data, the read
       pointer moved only while idle
     - proved in ``dma_axi``, argued for the slave rule
   * - ``llr_owner``
     - the decoder takes a token only while it holds no bank, and each port
       releases only the bank it owns, in order
     - specification
   * - ``out_order``
     - descriptor fields other than id, kind and modcod, and the
       configuration, are zero
     - the unit only copies them into records
   * - ``out_order``
     - combiner report fields other than the burst id and ``enabled`` are
       zero
     - the unit only copies them into the record's combiner words
   * - ``cap_replay``
     - burst ids count up by one, and no ``sow`` comes without a waiting
       descriptor
     - the monitor finds each window by id, and a ``sow`` without a
       descriptor breaks the specification's ordering rule
   * - ``cap_replay``
     - a dropped sample is reported on ``evt.overrun`` two clocks after it
       came in
     - timing of the RTL, which the specification does not give. A change of
       that delay must be carried into the harness and the simulation
       checker
   * - ``cap_replay``
     - acquisition requests only during its job, at most four in flight,
       and returns its result after its reads
     - the harness keeps four requests, and acquisition may always wait
   * - ``cap_replay``
     - the preamble index is below ``2 ** WINDOW_LEN_W`` (32)
     - the index names a window sample, and the ring keeps sample indices
       in ``WINDOW_LEN_W`` bits

What is not proved
------------------

* The DMA tail, the record order and the capture ring are bounded proofs of
  22, 27 and 18 clocks from reset (16 clocks for the exact acquisition
  reads). They cover the first records and bursts after reset, not a long
  run. The DMA wraps a ring within the bound, and its first fit checks
  against a tail ahead of the issue pointer come at clock 20 and later,
  but a run with many laps of each ring lies outside the bound. The output
  unit reaches
  its first one-frame burst at clock 21. The capture ring of 8 samples
  overruns from clock 8 and is lapped within the bound, but only by the first
  two or three windows. The first write one lap into a window being replayed
  comes at clock 14, so the bound holds only the first few words that the
  release frees during a replay, and a beat replayed from such a word lies
  at or past its end. These bounds grow costly quickly (each clock more
  roughly doubles the time), so deeper ones would not fit the target's time.
* Unbounded attempts that gave no answer before they were stopped: abc pdr
  on the DMA tail harness (10 minutes), the induction of the DMA tail
  harness with its helper invariants (10 minutes with yices, 8 with
  boolector), abc pdr on the output harness (15 minutes)
  and on the capture ring harness (6 minutes). The output unit and the
  capture ring have no induction helpers yet. These attempts were made with
  an earlier, tighter environment, and were not repeated.
* Sizes: records of up to 3 beats in the tail proof (12 in ``dma_axi``),
  rings far below the specification's minimum of 4 KB, a capture ring of 8 samples (the specification's minimum
  is 64) with two queue entries, codewords of at most four information
  words.
* Data values are not checked in the DMA (the retain buffer reads free data),
  the LLR banks or the output unit (derandomizer, CRC and the frame payload
  are not checked).
* The exact acquisition read check in ``cap_replay/reads`` rests on the
  delay of ``evt.overrun`` given under Assumptions.
* ``dma_wlast`` depends on two facts about the rest of the DMA that are
  argued above, not proved in one model.
* The chain of units (llr, decoder and output together) is not proved; each
  unit is proved against models of its neighbours written from the
  specification.
* Liveness (every record is eventually written, every burst replayed) is not
  proved. The Murphi models check the protocol's liveness (Protocol models).

Simulation counterparts
-----------------------

The same properties run as concurrent SVA in bound checkers in every unit and
top-level test:

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker and assertions
   * - ``dma_tail``
     - ``bdg_dma_chk`` (``tail_fit``, ``issue_in_ring``, ``head_in_ring``)
       and ``bdg_dma_fv_chk`` (``head_between_tail_and_issue``,
       ``burst_in_ring``, ``burst_past_unread``, ``burst_short_of_tail``)
   * - ``dma_axi``
     - ``bdg_dma_chk`` (``aw_outstanding``, ``outstanding_bound``) and
       ``bdg_dma_fv_chk`` (``wdata_moved_idle``)
   * - ``dma_wlast``
     - ``bdg_dma_chk`` (``w_after_aw``, ``w_last``)
   * - ``llr_owner``
     - ``bdg_llr_fv_chk`` (``cw_from_llr``, ``ldp_release_owned``,
       ``out_release_owned``, ``state_ldp``, ``state_out``, ``state_llr``,
       ``drain_oldest``, ``ram_rd_from_owner``, ``ram_wr_from_owner``,
       ``fill_owned``) and ``bdg_llr_chk`` (``a_legal``, ``a_cw_full``,
       ``a_fill_own``)
   * - ``out_order``
     - ``bdg_out_fv_chk`` (``frame_in_order``, ``status_after_frames``,
       ``frame_length``, ``status_length``) and ``bdg_out_chk`` (record
       framing)
   * - ``cap_replay``
     - ``bdg_cap_fv_chk`` (``replay_inside_burst``, ``replay_sample_kept``,
       ``read_requested``, ``read_last_flag``, ``read_sample_kept``) and
       ``bdg_cap_chk`` (``a_release_replay``, ``a_writer_replay``)

In simulation the status record's burst id is compared with the END token's,
because the unit testbench sends END descriptors of its own. The checkers key
window samples by burst id and index, so they need no tags. The capture
checker checks every acquisition read exactly, not one watched sample: it
keeps each stored sample, removes it (and every later sample of its window)
when ``evt.overrun`` reports it two clocks after it came in, and notes each
window that ended or overran, following the window queue from the START
descriptors on ``win_desc``. A read is the kept sample, or zero once the
sample is gone or its window ended or overran. Its window indices have the
ring's ``WINDOW_LEN_W`` bits plus a sign, so it follows every window that the
ring can index.

Running
-------

``make formal`` runs ``formal/Makefile``, which calls SymbiYosys once per
task, writes each run under ``build/formal/`` and prints its result and
time. One proof can be run alone, for example
``make -C formal dma_axi/prove``, and one planted fault as
``make -C formal fault/dma_axi_limit``. ``make -C formal proofs`` and
``make -C formal faults`` run either group alone. SymbiYosys, Yosys with its SystemVerilog
front end, ABC, yices and boolector must be on the path. ``TMPDIR`` is set to
``/tmp``, because ABC can hang under a long one.

Combiner delay line
-------------------

The combiner's input side reads both delay lines once per A beat (see
Combiner input side in the interface specification). The proof
``cmb_line`` covers one line, ``bdg_cmb_in_line``, with its history, RAM,
cached words and fetch engine. It shows that every read the specification
calls available is served, that every served sample is the one written at
its index, and that the RAM is never read at a word that is not yet written
or already overwritten. With the line under A's reads this means that A
beat ``j`` leaves the line once, in order, as A sample ``j - D``.

The harness writes any sample in any clock and reads in any clock at any
first index (task ``b_taps``, four taps, as B reads), or one clock after
each beat at the beat's index minus a delay that may change in any clock
(task ``a_path``, one tap, as A reads). It follows the specification's rule
for an available read: every tap written, at most ``REACH`` samples behind
the write count, and no jump (a first index moving by other than 0, 1 or 2,
or for A a delay moving by more than one) in this read or the 7 before it.
Such a read must have every tap served two clocks later. One watched sample,
free but fixed for the run, stands for all data: a served tap of an
available read at its index must carry its value. A shadow of the RAM's
addresses checks that each fetch reads the word it asks for, and each write
checks that its four samples are still in the history.

.. list-table::
   :header-rows: 1
   :widths: 22 30 14 14 10 10

   * - Task
     - Sizes
     - Engine
     - Depth
     - Time
     - Result
   * - ``cmb_line/b_taps``
     - ``LINE_SAMPLES`` = 16 (4 words), history of 8 samples,
       ``REACH`` = 12, 1-bit samples, 6-bit indices, at most 32 writes
     - abc pdr
     - unbounded
     - 309 s
     - proved
   * - ``cmb_line/a_path``
     - as ``b_taps``, one tap, delay up to 11, writes without limit
     - abc pdr
     - unbounded
     - 868 s
     - proved
   * - ``cmb_line/cover``
     - as ``b_taps``
     - smtbmc (yices)
     - 30 clocks
     - 1 s
     - all reached

Times are wall-clock times of the make targets, with the two proofs running
side by side on the shared machine. The covers reach a fetch waiting for a
write (clock 10), a read served from the cached words rather than the
history (15), and the watched sample read after the line has wrapped (19).

In ``a_path`` the writes go on without limit and the 6-bit indices wrap, so
the modular arithmetic of the counts and of the cached words is covered
there. ``b_taps`` keeps its write count below 32, two laps of the line, with
reads and clocks unlimited. The same task with wrapping indices fails
after 32 minutes, at step 76: the read point stays on one word while the
writes go once round the 6-bit index space, so a cached word of the
previous lap still matches the base and is served as the new one. With the
design's 32-bit indices this needs 2^32 B beats with no A beat in between,
which the specification does not rule out, so it is listed as a weakness
rather than fixed. The specification's ``REACH`` is
``LINE_SAMPLES - 32`` with a history of 32 samples. The proof allows reads
up to 4 samples short of the line, more than its sizes would scale to, so it
is the stronger claim. Two planted faults of ``formal/faults/faults.tsv`` go
with the proof: a fetch in the clock of a write, caught at step 13 by a wrong
sample, and a returning word landing in its old slot after a shift, caught
at step 14 by an available tap that is not served.

The proof leaves out the choice of the read points (models, clamp and
alignment), the zeros that the input side puts in for reads that are not
available, the Farrow interpolator and the rotator. The unit testbench
(``dv/cmb_in``) checks all of these against a model of the specification.
``bdg_cmb_in_chk`` holds the proof's properties as concurrent SVA
(``a_served_when_ok``, ``b_served_when_ok``, ``a_sample_exact``,
``g_b_tap[*].a_b_sample_exact``, ``a_a_history``, ``a_b_history``), and
also checks that every A beat is read once at its index minus D
(``a_one_read``) and that its pair leaves ``CMB_LATENCY`` clocks later
(``a_pair_out``, ``a_pair_from_beat``). Each task runs alone, for example as
``make -C formal cmb_line/b_taps``.
