Formal proofs
=============

The four correctness invariants of the block are proved with SymbiYosys at
small sizes. Each proof has a harness under ``formal/<name>/`` that
instantiates one unit (or one part of a unit), drives its inputs from small
environment models written from the interface specification, and checks the
invariant with immediate assertions. Yosys reads the RTL through its built-in
SystemVerilog front end, so the harnesses reach into the design by
hierarchical names where a proof needs internal state. ``make formal`` runs
every proof listed below, and fails when any of them fails, errors or ends
undecided.

Every property also exists as concurrent SVA in a bound checker, so the unit
and top-level tests check it in simulation (see Simulation counterparts).

Results
-------

Times are wall-clock times of one ``make -C formal -j 2`` run on an 8-core
machine shared with other work (load average 10 to 12 throughout), so two
proofs ran side by side and each ran slower than it would on an idle core.
The whole target, covers included, took 474 seconds, and the tasks add up to
939 seconds. ``make formal`` runs as many tasks at once as the machine has
cores, so on the 8-core CI machine it takes about as long as the longest
task, the capture ring (399 seconds under this load).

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
     - 1 s
     - proved
   * - ``wlast`` on the last beat of every burst and on no other, W only after
       its AW (``dma_wlast``)
     - ``bdg_dma_wdata``
     - bursts of 1 to 16 beats, up to eight waiting
     - smtbmc (yices)
     - unbounded (3-step induction)
     - 106 s
     - proved
   * - The DMA never passes the host's tail (``dma_tail``)
     - ``bdg_dma``
     - full DMA, records of 1 to 3 beats, frame ring 64 bytes at 0x0FE0
       (crosses a 4 KB boundary), status ring 48 bytes
     - abc bmc3
     - 21 clocks
     - 128 s
     - no failure within the bound
   * - Each LLR bank has exactly one owner (``llr_owner``)
     - ``bdg_llr``
     - three banks, up to three codewords of up to three column blocks
     - abc pdr
     - unbounded
     - 8 s
     - proved
   * - Frames leave in burst order with exact counts (``out_order``)
     - ``bdg_out``
     - up to three CW tokens per burst, one to four information words
     - abc bmc3
     - 27 clocks
     - 177 s
     - no failure within the bound
   * - No ring sample is overwritten before it is replayed, and none is
       replayed twice within a burst (``cap_replay``)
     - ``bdg_cap``
     - ``RING_SAMPLES`` = 8, ``QUEUE_DEPTH`` = 2, windows of up to 8
       samples
     - abc bmc3
     - 18 clocks
     - 399 s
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
     - 40 s
   * - ``dma_wlast``
     - the last beat of a 4-beat burst with three bursts waiting (7), a last
       beat taken with the output FIFO full (7)
     - 1 s
   * - ``dma_tail``
     - a record waiting for the tail (14), a record that wraps round the end
       of the frame ring (18)
     - 19 s
   * - ``llr_owner``
     - one bank with each owner while the third fills (12), a bank decoded
       and waiting for the output unit (12), the output unit freeing bank 2
       (16), two banks with the output unit and one with the decoder (23)
     - 6 s
   * - ``out_order``
     - the status record of the second burst (14), a status record counting
       one frame (21)
     - 47 s
   * - ``cap_replay``
     - an empty window ended in the clock of the next ``sow`` (3), a
       detected burst sent with ``skip`` because its start lies past the
       stored samples (6), an overrun (8), a read request taken while the
       previous one still returns samples (9), a nonzero acquisition read
       (10), the fourth sample of a window replayed (14)
     - 7 s

No proof has found a fault in the RTL so far.

Deliberate test faults
----------------------

To show that the assertions can fail, one-line faults were planted in a copy
of the RTL under the build folder and each proof was run against its copy.
These are deliberate test faults, never applied to the design. The bounded
proofs and ``llr_owner`` (abc pdr gives a trace from reset) ran as they are.
For the two induction proofs a failed step alone does not show a real trace,
so their faults were run as bounded checks of the cover task's model.

.. list-table::
   :header-rows: 1
   :widths: 12 22 30 36

   * - Proof
     - File
     - Fault (old text, new text)
     - Seen
   * - ``dma_tail``
     - ``bdg_dma_issue.sv``
     - ``size_slot_q[r] <= size_q[r] - SLOT_BYTES;`` to
       ``size_slot_q[r] <= size_q[r];``
     - a record taken that does not fit in front of the tail, clock 5
   * - ``dma_axi``
     - ``bdg_dma.sv``
     - ``... && !awvalid && wdata_idle;`` to ``... && !awvalid;`` in
       ``rewind_now``
     - the write data path moved while busy, clock 10
   * - ``dma_wlast``
     - ``bdg_dma_wdata.sv``
     - ``(queue_len == 5'd1)`` to ``(queue_len == 5'd2)`` in ``read_last``
     - ``wlast`` on a wrong beat, clock 4
   * - ``llr_owner``
     - ``bdg_llr_banks.sv``
     - ``(state[fill_ptr] == BANK_FREE)`` to
       ``(state[fill_ptr] != BANK_DECODING)`` in ``fill_free``
     - the decoder's release names a bank the decoder does not own, clock 23
   * - ``out_order``
     - ``bdg_out.sv``
     - ``frames_count <= frames_count + 1'b1;`` to
       ``frames_count <= frames_count;``
     - a status record with the wrong frame count, clock 21
   * - ``cap_replay``
     - ``bdg_cap_writer.sv``
     - ``word_free = !word_distance[WORD_W-1];`` to ``word_free = 1'b1;``
     - a replay beat that is not the window's sample, clock 13

Two more faults show where the bounds stop. With the fit check's other
branch forgetting the empty slot (``free_space <= to_tail - {1'b0,
SLOT_BYTES};`` to ``free_space <= to_tail;``, taken only while the tail is
ahead of the issue pointer) ``dma_tail`` passes its 21 clocks, because the
first record after the frame ring wraps is taken later than that. With the
outstanding limit removed from the issuer (``&& !outstanding_full`` dropped
from ``can_issue``) a bounded run of ``dma_axi`` found no failure in 50
clocks, because nine bursts take longer to issue. That fault fails the
induction step of ``dma_axi/prove``, so it cannot pass the proof, but no
trace from reset was produced.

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
  each response with its ``bresp`` until it is taken. In ``dma_tail`` it
  answers a burst only after the burst's last W beat.

``rst_n``, ``rx_rst_n``, ``enable``, ``reset_req`` and the responses (OKAY,
EXOKAY, SLVERR and DECERR) are free on every clock. The rings are fixed and
small, so that a record soon waits for the tail and the issue pointer soon
wraps. The frame ring is 64 bytes at 0x0FE0, so its bursts also split at the
4 KB boundary, and the status ring is 48 bytes, so a 3-beat record fills it.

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
(``INDUCTION_HELPERS``).

DMA AXI rules
~~~~~~~~~~~~~

``dma_axi`` uses the same environment with records of up to 12 beats and
larger rings, and a slave that may answer a burst as soon as its AW has gone.
That covers every legal slave, and the bound of eight holds by 4-step
induction. The harness also checks that the write data path is moved (on a
DMA reset or a dropped record) only while it is idle.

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
  descriptor was taken, and up to 7 more samples follow, gaps and all;
* the window closes with ``eow`` (with a free ``cut``) or with the next
  window's ``sow``, and in the clock of an ``eow`` a sample is either the
  next ``sow`` or outside every window;
* an ``eow`` while no window is open ends the oldest waiting window empty,
  and the next window's ``sow`` may come in the same clock;
* ``valid`` samples with ``in_win`` low come at any time outside a window.

Every window sample carries a tag made of its window number and its index,
never zero, and samples outside a window carry a value that is not a tag.
Acquisition takes one job at a time and may have up to four read requests in
flight, each of one to seven samples from any start from 0 to 15. It returns
its result once its reads are done, with a free detection and a free
preamble index over the whole 17-bit range. The replay sink, the descriptor
sink and burst done (with any burst id) are free. The real RAM model is
used, two words of four samples, so the writer laps the ring within a few
windows.

The harness checks that every replay beat is the tag of the next index of the
burst's own window, starting at the preamble index minus ``REPLAY_LEAD``, or
zero before the window start, so a sample overwritten before its replay or
sent twice shows up at once. It also checks that every acquisition read is
the sample asked for or zero, in request order, with ``rd_last`` on the last
sample of each request.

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
   * - ``dma_tail``
     - a response only for a burst whose last W beat has gone
     - AXI4
   * - ``dma_axi``
     - a response only for a burst whose AW has gone
     - AXI4 (looser than ``dma_tail``)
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
   * - ``cap_replay``
     - burst ids count up by one, and no ``sow`` comes without a waiting
       descriptor
     - the monitor finds each window by id, and a ``sow`` without a
       descriptor breaks the specification's ordering rule
   * - ``cap_replay``
     - acquisition requests only during its job, at most four in flight,
       and returns its result after its reads
     - the harness keeps four requests, and acquisition may always wait

What is not proved
------------------

* The DMA tail, the record order and the capture ring are bounded proofs of
  21, 27 and 18 clocks from reset. They cover the first records and bursts
  after reset, not a long run. The DMA reaches its first wrap of the frame
  ring at clock 18, so a record taken after the wrap with the tail ahead of
  the issue pointer lies outside the bound (see the fault above). The
  output unit reaches its first one-frame burst at clock 21. The capture ring
  of 8 samples overruns from clock 8 and is lapped within the bound, but only
  by the first two or three windows. Its bound grows costly quickly (17
  clocks took 87 seconds in a separate run, 18 clocks 399 seconds in the
  run above), so a deeper one would not fit the target's time.
* Unbounded attempts that gave no answer before they were stopped: abc pdr
  on the DMA tail harness (10 minutes), the induction of the DMA tail
  harness with its helper invariants (10 minutes with yices, 8 with
  boolector), abc pdr on the output harness (15 minutes)
  and on the capture ring harness (6 minutes). The output unit and the
  capture ring have no induction helpers yet. These attempts were made with
  an earlier, tighter environment, and were not repeated.
* Sizes: records of up to 3 beats in the tail proof (12 in ``dma_axi``),
  rings far below the specification's minimum of 4 KB, a capture ring of 8
  samples (the specification's minimum is 64) with two queue entries,
  codewords of at most four information words.
* Data values are not checked in the DMA (the retain buffer reads free data),
  the LLR banks or the output unit (derandomizer, CRC and the frame payload
  are not checked). An acquisition read of zero is accepted for any index,
  so a stored sample read back as zero would not be seen.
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
       ``read_requested``, ``read_last_flag``, ``read_sample_kept``)

In simulation the status record's burst id is compared with the END token's,
because the unit testbench sends END descriptors of its own. The checkers key
window samples by burst id and index, so they need no tags.

Running
-------

``make formal`` runs ``formal/Makefile``, which calls SymbiYosys once per
task, writes each run under ``build/formal/`` and prints its result and
time. One proof can be run alone, for example
``make -C formal dma_axi/prove``. SymbiYosys, Yosys with its SystemVerilog
front end, ABC, yices and boolector must be on the path. ``TMPDIR`` is set to
``/tmp``, because ABC can hang under a long one.
