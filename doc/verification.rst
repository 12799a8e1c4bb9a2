Verification
============

The block is checked at the top level by a class-based SystemVerilog
testbench that drives the ports the way the system does: a DDC model on
``s_axis_iq``, a host on the register port, host memory behind the DMA
master, and a PPS source. Expected values come from a transaction-level
reference model written from the interface specification, never from the
design. The same testbench runs under the simulator and under Verilator 5.052
(``--binary --timing --assert``), from random initial register state, with
every bound checker active. Units that need more than the top level can show
(acquisition, decoder, capture ring, DMA) have testbenches of their own under
``dv/<unit>/``; this document covers the top level and the model.

Reference model
---------------

The model lives in ``dv/common`` as the package ``bdg_tb_pkg``. It has two
kinds of parts.

Bit-exact parts follow the specification to the bit:

* the preamble and derandomizer LFSRs in the Galois form of the burst format;
* the CRC-32, byte by byte as zlib computes it (checked against zlib, see
  below);
* the RM(32,6) header encoder and the fast Hadamard decision with the lowest
  index winning a tie;
* the codeword bit order (lane order inside each column block, punctured
  blocks dropped) and the information block layout of payload, CRC and
  randomization;
* the LDPC encoder (``bdg_ldpc_encoder``) and the layered min-sum decoder
  (``bdg_ldpc_model``), loaded from the shipped code tables in
  ``bdg_codes_pkg``.

The receive chain is modelled in floating point with the scaling of the
specification, so that each stage can be checked with a stated tolerance:

.. list-table::
   :header-rows: 1

   * - Stage
     - Model
   * - Front end
     - NCO removing the entry's Doppler and rate per input sample, CIC as five
       boxcars followed by the profile's shift and gain, the 33 loaded FIR
       taps, the specified 27-tap halfband, and the AGC update rule without
       output rounding. The 18-bit rails are clamped after the shift, the
       gain, the FIR and the halfband, as the specification's ``sat(18, ...)``
       does. Filters are applied without delay, which is what the window
       opening one group delay late gives at the ports.
   * - Acquisition
     - Segment sums by preamble sign over 2W hypotheses, zero-padded FFT of N
       points, magnitude squared, peak and neighbours within the bin limit,
       the CFAR test ``C x peak > alpha x (S - E)`` and parabolic
       interpolation on both axes, with a neighbour that was not searched
       taken as 0.
   * - Timing
     - Cubic interpolation at two samples per symbol, Gardner detector
       forced to 0 between equal preamble symbols, second-order loop at the
       profile's ``tim_bn`` with the unit's loop delay of 8 symbols, started
       at the acquisition index with no rate error. The detector is divided
       by the mean on-time power, so the loop gain follows neither the AGC
       nor the burst's level.
   * - Carrier
     - Data-aided detector on the preamble and decision-directed (or Costas)
       detector elsewhere, third-order loop at the profile's preamble and
       tracking bandwidths (rate gain 0 on the preamble), unique-word
       quarter-turn resolution.
   * - Demapper
     - Data-aided Es/N0 over the second half of the preamble, M2M4 over
       blocks of B payload symbols, and 6-bit LLRs with the gain
       ``4 A / N0 x llr_scale / 16`` (divided by sqrt(2) for QPSK). In PSK
       and PM bursts alike, payload blocks 0 and 1 take the preamble
       estimate's gain and every later block b that of block b - 2, unless
       Es or N0 of block b - 2 is not above 0 and the gain in use stays.

The front-end model keeps its rails in 18-bit LSBs from the CIC's shift to the
AGC and clamps them to -131,072 and 131,071. It clamps a value before
rounding, so a value less than an LSB beyond a limit counts as clamped where
the front end only rounds it onto the limit. The model counts the clamped
values of each stage per rail and sign, which a test reads after
``predict()``. Each PSK prediction prints the counts of its burst, and every
test prints the totals over all its model runs before its verdict, for
example::

    model: burst 0 front-end clamps +I -I +Q -Q: CIC shift 45 70 75 66 of 10531, ...

The sent Es/N0 that the preamble estimates are held to is measured with the
clamps off, because clamping the signal and the noise apart would describe
neither the sent samples nor their clamped sum.

At the top level the model rebuilds the exact input samples of each window
(the DDC model's samples are a pure function of the sample index), runs the
front end, the search and the loops on them, decodes the header, and runs the
bit-exact decoder on its own LLRs. Because the front end is not modelled to
the bit, the decoder result is a prediction of the outcome (parity and CRC
flags), not of the iteration count. Frames are checked against the
generator's payload.

Where a test must know exactly which samples a window holds, it uses the
bit-exact models of the unit testbenches instead: the front end's integer
filter chain, which is exact for an entry without Doppler on a profile with
the AGC held, and the acquisition search. Every acquisition field of the
status record then has one right value, and a window that holds one sample
too many or too few shows in its peak, noise and phase.

Burst generator and channel
---------------------------

``bdg_burst`` randomizes scalars only: the modcod entry among the loaded
ones, Es/N0, the Doppler and Doppler rate predicted by the schedule entry,
the residual frequency (in thousandths of an acquisition bin) and rate, the
arrival time inside the timing window (half symbols and a fraction), the
symbol-rate error (ppm) and the carrier phase. ``bdg_burst_gen`` then builds
the payload bits in plain code, the CRC, the randomization, the encoding, the
bit order, the BPSK and QPSK mapping, the preamble, the four header copies
and the unique words. The channel applies root-raised-cosine pulses
(roll-off 0.35, matching the FIR taps the testbench loads), the symbol-rate
error, the arrival time, the carrier phase, frequency and rate, and adds AWGN
at a fixed noise floor, the signal amplitude setting Es/N0.

Testbench components
--------------------

.. list-table::
   :header-rows: 1

   * - Component
     - Behaviour
   * - DDC model (``bdg_iq_driver``)
     - Drives sample n in the clock at or after ``t0 + n Ts`` of the time
       counter, delayed by a jitter of up to ``jitter_max`` clocks that is a
       function of n (so the model knows the clock each sample is taken in),
       and counts samples refused while ``s_axis_iq_tready`` is low.
   * - Register master (``bdg_axil_master``)
     - Address and data in either order with random delays, random ``BREADY``
       and ``RREADY``, response checks, one access at a time.
   * - Host memory (``bdg_axi_mem``)
     - Random ``AWREADY`` and ``WREADY``, random B latency, SLVERR or DECERR
       injection by burst number, and protocol checks (INCR, 16-byte beats,
       at most 16 beats, no 4 KB crossing, W after AW, ``WLAST`` placement).
   * - Register helpers (``bdg_regs``, ``bdg_profile_cfg``)
     - Program a profile from the symbol rate, input rate, R, halfband, P, L,
       N, W, bin limit, CFAR ratio, loop bandwidths and front-end gains, using
       the specification's formulas for the sample period, group delay
       (``round(D T) + L`` with the front-end latency L of 57 clocks),
       frequency scale, FIR taps and loop gains. Also schedule entries,
       modcod entries (words 1 to 3 before word 0), the code table and the
       rings. Loop gains use the detector gains of the tracking section with
       the symbol amplitude on the 16-bit rails (6 times the 12-bit sample):
       ``0.6 A^2 / 2^12`` per sample for timing, ``A`` per radian for the
       preamble and ``sqrt(2) A`` for QPSK tracking. The preamble sees about
       unity AGC gain and the payload the settled gain, which the model's
       front end supplies. ``pre_k3`` is written as 0, because over a
       256-symbol preamble the rate accumulator only collects noise, and the
       rate error it leaves walks the carrier off over a 2,000-symbol
       payload (seen as a loop that ended at 0.02 cycles per symbol).
   * - Host (``bdg_host``)
     - Reads the status head and then the frame head, parses the frame
       records and then the status records between tail and head, hands
       them to the scoreboard and advances the tails. Reading the status
       head first means every frame of a burst whose status record is seen
       has already been written.
   * - Scoreboard (``bdg_scoreboard``)
     - Checks every frame and status record in burst order (below).

Scoreboard checks
-----------------

Every status record is matched to the next expected burst, so counts and
order are exact in both rings. The status record must carry the burst id,
entry, profile, page, window time and flags the scenario implies, and its
frame count, CRC ok count and parity ok count must equal what the frame
records seen for that burst carry. Frame and status sequence numbers must
count up by one from zero. On every status record the overrun flag must be
set exactly when the dropped-sample count is nonzero, and a frame record with
``overrun`` set needs its burst's status record to have it too.

For each frame record the scoreboard checks the header fields, payload and
record lengths, ``truncated`` against the model, ``overrun`` clear,
iterations within 1 to the cap, the parity flag against the model's decode,
``CRC ok`` against the two CRC fields, the computed CRC against the
generator, and every byte of the information block against the generator's
payload and CRC. A codeword with ``truncated`` set is held to the model's
decode of its LLRs with the erased ones at zero instead: ``CRC ok`` must be
the model's, and when parity passed both CRC fields must be those of the
model's block, because erased LLRs can leave the decoder on a codeword
other than the one sent. Two checks hold
whether or not the frame decoded, and show a record that was written only in
part: the received CRC field must equal the last four bytes of the block, and
the padding after the block must be zero. The frame ring is filled with
``0xA5`` before the test, so bytes the DMA never wrote cannot pass for
zeros.

Records of both rings leave through one port in order. The host model tags
each record with the number of the AXI burst that wrote its first beat, so
the order of records across the two rings can be checked, not only the order
within each ring.

Receive reset
~~~~~~~~~~~~~

A receive reset drops the bursts still in the chain, but frame records that
were handed whole to the DMA before it are still written. The scoreboard is
told which bursts the reset dropped and then accepts, for each of them, frame
records that

* are whole and correct as above (against the model's decode of that burst),
* come in codeword order from codeword 0,
* carry frame sequence numbers that continue the count from before the reset,
* were written by an AXI burst earlier than every record of a burst taken
  after the reset.

A status record of a dropped burst, a frame record of a dropped burst
written after a record of a later burst, or a record that is not whole is an
error. Sequence numbers of the bursts taken after the reset restart at
zero.

The random receive reset tests write CTRL.rx_reset too often for the
scoreboard to be told each time which bursts were dropped. While their resets
run, the host only checks what holds across any number of resets: a record's
sequence number is the one before it plus one, or 0, and status records come
in take order with at most one per entry. Once the chain is idle the counters
must account for every entry, and the scoreboard then checks two bursts in
full as above.

For a detected burst the status record is checked against the generator and
the model with these tolerances:

.. list-table::
   :header-rows: 1

   * - Field
     - Expected
     - Tolerance
   * - arrival time
     - window time plus the model's interpolated preamble index (on the same
       input samples) times the sample period
     - 1 clock plus 0.1 sample
   * - ``acq.freq``
     - residual carrier after the front-end NCO at the arrival time
     - 0.5 bin
   * - ``acq.index``
     - within one sample of ``peak_hyp``
     - exact rule
   * - SNR, preamble
     - Es/N0 of the sent samples over the estimate's symbols (see the model
       check below)
     - 2 dB
   * - lock and slips
     - locked, no slip
     - exact
   * - modcod index
     - index sent in the header
     - exact

The 1 clock of the arrival time tolerance comes from the specification,
because the block truncates the arrival time to whole clocks. The window
opens ``round(D T) + L`` clocks after the start, and the model takes the
window's first sample from the same register value and the DDC model's
accept clocks, so the group delay adds nothing. What is left is the
difference between the block's fixed-point front end and AGC and the
model's floating-point ones in the interpolated index, for which we allow
0.1 sample (0.85 clock at 8.5 clocks per sample). Over about 90 status
records in the top-level tests of ``make test`` the block's arrival was 0.03
to 0.95 clock below the model's, which is the truncation. The index itself
is checked against the true preamble start in the model check below.
``+fe_latency=N`` overrides L for debugging.

The carrier frequency and the timing rate at the end of the burst are printed
next to the channel's values with each status record. They are not checked,
because the specification gives no tolerance for them, but they show which
loop lost the burst when a decode fails.

Before any expectation is used the model must recover the burst itself:
detection, index within half a sample of the truth, the header index, the
preamble SNR and every codeword decoded. A test fails if the model fails, so
a broken generator cannot pass silently.

The preamble SNR is held within 1.5 dB of the Es/N0 that the sent samples
have over the same 128 symbols, not of the generator's setting. We take the
burst's signal and the noise apart, run each through the front end at a
fixed gain, and compare them at the true symbol instants. Over so few
symbols the noise alone moves Es/N0 by about 0.4 dB (one standard
deviation). In ``top_random_in_turn`` under the simulator a burst sent at
7.60 dB had 6.47 dB over those symbols and 7.51 dB over its payload, and
over its first seven bursts the model's estimate was 0.26 to 0.56 dB below
the realized value, because of its loop jitter and the AGC still settling
over the preamble.

Tests
-----

Each test is one line of ``dv/top/tests.list`` and has a cycle watchdog.
The seed of a line is also passed as ``+seed``, which seeds the burst
generator, host memory and register master, so every test has its own
bursts. The generator's ``randomize()`` gives different values under the two
simulators, so the bursts also differ between them. IEEE 1800-2017 defines
the algorithm of ``$random`` and the ``$dist_`` functions (Annex N) but, for
``srandom()`` and ``randomize()``, only their seeding and random stability
within one simulator (18.13 and 18.14), so both simulators are right. To run
one simulator's bursts under the other, ``+burst_draws_out=FILE`` writes the
ten scalars that ``randomize()`` draws for each burst of the environment's
``new_burst`` (code, Es/N0, residual, rate errors, arrival, phase and
Doppler), one line a burst, and ``+burst_draws_in=FILE`` replaces the draws
with the lines of such a file in order. The PM bursts and the bursts of
``top_random`` and the throughput tests draw their own and are not covered.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_smoke``
     - Reset, register reads and writes, an entry whose start has passed and
       an entry with an unwritten profile
     - Reset values of ID, CTRL, STATUS, the LFSR, unique-word and decoder
       registers, SLVERR on an unmapped address and on a refused producer
       index, the time counter, one status record with ``missed`` and one
       with ``config error``, the counters, SCHED_CONS, the status ring head,
       IRQ_STATUS bits and the ``irq`` output with its W1C clear
   * - ``top_main_path``
     - Two bursts back to back with a 256-symbol guard: QPSK, rate 1/2,
       1,024-bit code (``r12_k1024``), two codewords, 25 Msym/s from
       100 Msps, R = 1 with the halfband, P = 256, L = 8, N = 64, W = 32,
       Es/N0 6 dB, Doppler, Doppler rate and symbol-rate error on, input
       valid jitter of up to 2 clocks, host memory ready 70% (AW) and 80% (W)
       of clocks with B latency of 1 to 12 clocks
     - Every frame and status record, and the frame, status, opened and
       detected counters
   * - ``top_touching_windows``
     - The same bursts with each entry starting where the previous window
       ends, so the start cuts the previous window one group delay early
     - Two status records and all frames, IRQ WIN_CUT set. The ``window
       cut`` flag of the first record may be either value, because the ring
       adds the cut to END only if it came before END left
   * - ``top_empty_entry``
     - A header naming modcod index 9, never written, then a normal burst
     - Status record with ``detect`` and ``empty entry``, modcod index 9, no
       frames, then the normal burst
   * - ``top_noise_only``
     - A window with noise only, then a normal burst
     - Status record with ``no detection`` and no frames, then the normal
       burst
   * - ``top_acq_bin_edge``
     - Two bursts of ``top_main_path`` on the unpadded profile (P = 512,
       N = 64, see Acquisition corner cases below) with residual carriers
       of +4.5 and -2.5 bins, no residual rate
     - Every frame and status record, the acquisition frequency within
       0.05 bin of the model's search on the same samples, the opened and
       detected counters, and every peak bin within the bin limit
   * - ``top_acq_search_limit``
     - Four such bursts at +7.7, +9, -7.7 and -9 bins with a bin limit of 8
     - The bursts 0.3 bin inside the limit detected and decoded, with every
       record checked as above. The bursts one bin past it give status
       records with ``no detection``, no frames and a peak bin within the
       limit. CNT_DETECTED 2
   * - ``top_host_stall``
     - Four bursts while host memory accepts no write until the third window
       is half written
     - No record while stalled, then all four bursts in order and decoded
   * - ``top_rx_reset``
     - Receive reset after the first burst has left the air and is in the
       chain, and a second entry starting about 40 clocks after the reset
       ends
     - The receive reset rule above for the dropped burst (whole frame
       records in order ahead of the second burst, no status record), the
       second burst with burst id 0 and both sequence numbers restarted,
       CNT_DROPPED, IRQ_RX_RESET_DONE, at most 32 input samples refused
   * - ``top_dma_error``
     - The two bursts of ``top_main_path`` with SLVERR on the second AXI burst
       (the first burst's second frame record), then a DMA reset
     - DMA halted with SLVERR, the frame ring and the failing burst's address
       in DMA_ERR, IRQ DMA_ERROR, only the record before the error visible
       while halted, IRQ DMA_RESET_DONE, then every record exactly once and
       in order
   * - ``top_ring_wrap``
     - Three bursts with 256-symbol guards on a build with an 8,192-sample
       capture ring (``tb_top_ring8k.f``). Each window stores about 5,150
       samples, so the second window runs across the ring end
     - Every frame and status record. The test fails if its own plan puts no
       window across the ring end. The full 131,072-sample ring would need
       about 25 such bursts and over a million clocks, past the run time we
       allow a test
   * - ``top_page_switch``
     - Index 5 names a QPSK two-codeword entry on page 0 and a BPSK
       one-codeword entry on page 1. Two bursts on page 0, CTRL.page switched
       to 1 while the second is in the chain, a third burst sent with the
       page 1 entry, then page 0 index 5 cleared once PAGE0_INFLIGHT is 0
     - Page bit and decode of every burst, PAGE0_INFLIGHT nonzero after the
       switch and draining to 0, PAGE1_INFLIGHT 0 at the end
   * - ``top_cap_min_guard``
     - Three bursts in windows that touch, the decoder capped at one
       iteration (DEC_CTRL = 0x0C01)
     - Every record, iterations exactly 1, parity flags against the model's
       decode at the same cap, which must fail at least one codeword,
       IRQ WIN_CUT
   * - ``top_gaps_overrun``
     - Ten bursts on the 8,192-sample ring build. The first two have three
       input valid gaps of 40 to 400 clocks in their payload, after which
       the DDC model catches up at one sample per clock. Host memory accepts
       nothing until the last window has passed, so the chain backs up into
       the ring
     - Full checks on the first two bursts. On the others the ids, order,
       sequence numbers and the overrun consistency. At least one overrun,
       CNT_OVERRUN equal to the sum of the dropped counts, IRQ OVERRUN
   * - ``top_throughput``
     - Eight back-to-back bursts at the top rate (see Sustained throughput
       below): QPSK at 50 Msym/s from 200 Msps, R = 1 with the halfband,
       P = 1,024, L = 16, N = 128, W = 64, two codewords of ``r45_k16384``
       per burst, decoder cap 25, Es/N0 7 dB, each window starting 256
       symbols after the previous burst's last symbol. Input valid jitter of
       up to 1 clock and two valid gaps of 16 to 128 clocks in each payload,
       host memory ready 90% of clocks with B latency of 1 to 8 clocks
     - Every frame and status record, CRC and parity ok on every frame,
       CNT_OVERRUN, CNT_MISSED, CNT_CRC_FAIL and CNT_PARITY_FAIL 0, the
       opened, detected, frame and status counters, IRQ OVERRUN, MISSED and
       WIN_CUT clear, no input sample refused, and every status record
       written within the drain margin of its burst's last symbol
   * - ``top_throughput_cap``
     - The bursts of ``top_throughput`` at Es/N0 9 dB, with the payload of
       every codeword replaced by random QPSK symbols, so no codeword is
       sent and the decoder runs every one to the cap of 25 (see Sustained
       throughput below)
     - The checks of ``top_throughput``, except that every frame must have
       parity, CRC and iteration count equal to the model's (failed, failed,
       25), with CNT_CRC_FAIL and CNT_PARITY_FAIL 16. The model must itself
       fail every codeword at the cap

   * - ``top_rst_mid_traffic``
     - Three bursts of ``top_main_path`` with 64-symbol guards. Responses
       are held from the end of the second burst, and ``rst_n`` is asserted
       for 2 to 20 clocks while the third window is open, the second burst's
       records are outstanding and a register write and read have been
       answered but not taken. In the first clock after it a register write
       (IRQ_ENABLE), a read (SCHED_PROD) and a sample are presented, then
       the block is programmed again and two new bursts are sent
     - AW, W and AR taken in the first clock, the sample of that clock
       refused and the next two taken, ``m_axi_bready`` high in the first
       clock, the reset values of CTRL, STATUS, IRQ_STATUS, the schedule
       indices, the in-flight counts, ring registers and heads, DMA_ERR,
       PPS_CTRL, DEC_CTRL, a profile word, a modcod valid bit, every counter
       and the time counter, then both new bursts with ids and sequence
       numbers from 0 and the counters
   * - ``top_rx_reset_mid_traffic``
     - The same three bursts and a fourth entry whose window starts 200
       clocks before the third window would close. CTRL.rx_reset is written
       together with a code table read while the third window is open and
       the second burst's records wait for held responses, which are
       released at the reset. A code table write and read are issued in the
       reset, and an input valid gap makes samples come every clock through
       its end
     - The read across the reset start (OKAY with the word, or SLVERR with
       0), CTRL.rx_reset read in the reset, the code table accesses
       answered 1 to 10 clocks after the reset ends, a sample taken in its
       first clock, the second burst's records with the sequence numbers of
       before, no status record for the third, the fourth burst with id 0
       and restarted sequences, CNT_DROPPED, SCHED_CONS, IRQ RX_RESET_DONE,
       STATUS.rx_reset clear and IRQ WIN_CUT clear
   * - ``top_rx_reset_decoding``
     - Two bursts and a third entry. Code table reads are issued from the
       end of the second burst's first codeword until one is held back by
       the decoder, and CTRL.rx_reset is written while it waits
     - The held read answered OKAY with the word after the reset ends,
       because the decoder never took it, no status record for the second
       burst, the third entry taken after the reset as burst 0 and decoded,
       CNT_DROPPED 1, SCHED_CONS, IRQ RX_RESET_DONE
   * - ``top_dma_reset_mid_traffic``
     - The same three bursts. Responses are held from the end of the second
       burst, CTRL.dma_reset is written as soon as its first record is
       outstanding, so its other records reach the DMA while the reset
       waits, and the responses are released 300 register reads later
     - CTRL.dma_reset and STATUS.dma_reset set while responses are held,
       every issued burst's W beats sent, no AW first presented while the
       reset runs and AWs after it, IRQ DMA_RESET_DONE without DMA_ERROR,
       the DMA not halted, then every record exactly once, CNT_DROPPED 0
   * - ``top_dma_reset_rewrite``
     - The DMA enabled and idle. CTRL = dma_enable | dma_reset is written
       once, twice with the second ``BVALID`` 2 clocks to L + 3 clocks after
       the first (L is the length of the lone write's request, 3 clocks), each
       case with CTRL read back to back from the even and from the odd
       clocks, and only IRQ DMA_RESET_DONE enabled. Then six records with
       responses held, a DMA reset and read-modify-writes of CTRL.page while
       it runs, and a SLVERR on a status record followed by a DMA reset
     - CTRL.dma_reset in every sampled clock. A second write that takes
       effect while the request is raised changes nothing, one at the edge
       that ends it keeps it raised with ``irq`` low and ends with a second
       reset, and a later one starts a new request. Every request ends within
       100 clocks of the last write and ``irq`` rises in the clock after the
       drop. Then CTRL 0x00000013 and IRQ DMA_RESET_DONE after the
       read-modify-writes, DMA_ERR 0x112 and its address at the halt and
       0x012 after the DMA reset, every record exactly once and in order, and
       the block idle
   * - ``top_dma_reset_random_1`` to ``_4``
     - Seeded random traffic (``+test=top_dma_reset_random``, seeds 91 to
       94, seed 93 with ``+bursts=0``): 120 to 270 configuration-error
       entries handed on at random times and two bursts of ``top_main_path``
       with two to four codewords, an 8 KB or 16 KB frame ring and a 4 KB
       status ring, whose tails the host moves by a random number of records
       at random times. Host memory ready 30% to 100% of clocks with B latency
       of 1 to 48 clocks, drawn again now and then. Software picks, every 20
       to 1,000 clocks, a plain DMA reset, one with CTRL read-modify-written
       while it runs, CTRL.dma_reset written back to back until ``irq``
       rises, two writes 4 to 8 clocks apart, a SLVERR, DECERR or EXOKAY on a
       burst a few ahead, an error on a burst whose response is held while a
       DMA reset waits, or a receive reset while no burst is between its take
       and its status record. Only IRQ DMA_RESET_DONE is enabled
     - From the register port, ``irq`` and the DMA port: CTRL and STATUS
       dma_reset read 1 only after a write and 0 only after an end, no end
       in the clock of a write's ``BVALID``, IRQ DMA_RESET_DONE at every end
       that ``irq`` can show, every request ended, never before the responses
       of the bursts presented before it and at most 32 clocks after the last
       write or response, and no AW first presented from the second clock
       after a write to the end of its reset, or after a failing response
       while halted. At a halt DMA_ERR, its address and IRQ DMA_ERROR, nothing
       outstanding, the heads held, the halt kept until the DMA reset and
       gone after it, with IRQ DMA_ERROR not set again. An error while a
       reset waits is reported at its end without a halt, and EXOKAY is
       taken as OKAY. The bytes of a failed burst are set to 0xA5 in host
       memory, so its record must come again. Every record is read once, in
       order and with its sequence number, entries lack a record only where
       a receive reset came between, for each receive reset the records kept
       and the CNT_DROPPED increase add up to the entries taken, and the
       block is idle at the end
   * - ``top_rx_reset_record_held``
     - 100 to 140 configuration-error entries with an 8 KB frame ring and a
       4 KB status ring whose tails the host holds, so 63 records fill the
       ring, 16 fill the retain buffer's record slots and the output unit
       holds the next one. CTRL.rx_reset is written 12,000 to 16,000 clocks
       in, and a register write, a read and a sample are presented in clock
       e + 17. The host then reads the rings
     - No checker assertion, AW, W, AR and the sample taken in clock e + 17,
       IRQ RX_RESET_DONE read there, the 79 records kept with the sequence
       numbers of before, CNT_DROPPED equal to the entries taken and not
       kept, the later entries with burst ids and sequence numbers from 0,
       records and CNT_DROPPED adding up to the entries, and the block idle
       at the end (STATUS 0, in-flight count 0, heads at the tails, nothing
       outstanding)
   * - ``top_rx_reset_record_held_bus_error``
     - As ``top_rx_reset_record_held``, with the host reading and a SLVERR
       on the status record of the 10th to 30th entry, so the halted DMA
       fills its buffer. A DMA reset follows the receive reset
     - As ``top_rx_reset_record_held``, with the failing record and the 15
       behind it kept, DMA_ERR 0x112 before and 0x012 after the DMA reset
   * - ``top_rx_reset_record_held_bursts``
     - As ``top_rx_reset_record_held``, with two bursts of ``top_main_path``
       as entries 70 and 71, so their four frame records wait in the buffer
       behind the full status ring. The reset comes 3,000 clocks after both
       bursts' records reached the DMA
     - As ``top_rx_reset_record_held``, with 75 status records kept, and both
       bursts decoded against the model
   * - ``top_rx_reset_random_1`` to ``_3``
     - 80 to 95 configuration-error entries, then 8 bursts (10 in ``_3``)
       with 2 to 10 more configuration errors after each, on an 8 KB frame
       ring and a 4 KB status ring. The host holds both tails up to the
       middle burst and then alternates 3,000 to 30,000 clocks of stalling
       and of reading. CTRL.rx_reset is written 16 times (30 in ``_3``),
       each after a random gap, either at once or once the testbench sees a
       record held on the record port, a held link inside the chain or a
       data beat on its way (seeds 91 to 93). After the chain is idle, one
       more receive reset and two bursts at a time fixed by the seed
     - No checker assertion, the sequence numbers and take order of the
       records read during the resets (see Receive reset above), CNT_STATUS
       and CNT_FRAMES equal to the records read, CNT_STATUS and CNT_DROPPED
       adding up to the entries, in-flight count 0 and nothing outstanding,
       then the two bursts decoded against the model with CNT_DROPPED
       unchanged. The testbench counts, per link, the resets at which it was
       valid and the resets at which it was held (valid and not ready) in
       clock e, and the test needs a record held at one reset and a held link
       inside the chain at one
   * - ``top_random_1`` to ``_3``
     - Twelve constrained-random bursts per seed (``+test=top_random``,
       seeds 17 to 19) over the twelve modcod entries below, each at a
       random header index. The generator draws the entry, Es/N0, Doppler,
       Doppler rate, residual frequency and rate, arrival time and
       symbol-rate error. Windows touch one time in five and are otherwise
       32 to 400 symbols apart. Host memory ready (30% to 100% of clocks)
       and B latency change every 2,000 to 30,000 clocks, and the input
       jitter, register master delays and host poll interval are drawn per
       seed
     - Every frame and status record, and the status, frame, opened,
       detected, CRC fail, parity fail and overrun counters
   * - ``top_long_burst``
     - One burst of 40 codewords of ``r12_k1024`` in QPSK (43,904 symbols)
       at the reference mode of ``top_main_path``, Es/N0 6 dB, Doppler and
       Doppler rate on, a symbol-rate error of at most 2 ppm, host memory
       as in ``top_main_path``
     - All 40 frame records and the status record as above, with codeword
       indices and counts past the old 4-bit limit, and the frame, status,
       CRC fail, parity fail and overrun counters
   * - ``top_long_burst_63``
     - The same with 63 codewords of ``r23_k1024`` in QPSK (52,800
       symbols), the largest count of the codewords field, at Es/N0
       7.5 dB
     - The same checks for 63 frame records
   * - ``top_long_burst_ring8k``, ``top_long_burst_ring8k_seed21``
     - The burst of ``top_long_burst`` on the build with an 8,192-sample
       capture ring, so its window of about 87,800 samples laps the ring ten
       times while the replay releases words behind it (seeds 24 and 21, the
       second being the seed of ``top_long_burst``)
     - The same checks as ``top_long_burst``, with the overrun counter at 0
   * - ``top_random_in_turn``
     - Twelve bursts as in ``top_random`` (``+in_turn``, seed 22), which take
       the twelve entries of its table in turn, so that every one is decoded
     - As ``top_random``
   * - ``top_random_long``
     - Six bursts as in ``top_random`` (``+table=long``, seed 21), which
       take in turn the entries left out of its table: ``r12_k16384`` and
       ``r23_k16384`` in BPSK and QPSK, ``r23_k4096`` and ``r45_k16384`` in
       BPSK, one codeword each, with Es/N0 ranges of the same code rate and
       modulation
     - As ``top_random``
   * - ``top_fe_saturation``
     - Two QPSK bursts of ``r12_k1024`` (two codewords) at Es/N0 6 dB,
       16.7 Msym/s from 200 Msps with R = 3 and the halfband, Doppler,
       Doppler rate and symbol-rate error on, input jitter of up to 2 clocks
       (seed 101). The input noise is 1,400 rms per rail, and the profile
       sets ``cic_shift`` 2, ``cic_gain`` 40,000 and a FIR DC gain of 1.35,
       about 20 times the usual CIC normalization at R = 3, so that all four
       18-bit rail stages clamp on both rails and both signs
     - Every frame and status record against the model with its clamps, and
       the frame, status and detected counters. From the model's counts, each
       burst must clamp at least 20 values at every stage, rail and sign, and
       at least 5% of the FIR's rail values
   * - ``top_fe_agc_floor``
     - Three windows at R = 1 with the halfband off, ``cic_gain`` 32,768,
       only the FIR's centre tap (1.0) and ``agc_shift`` 2, 1 and 0
       (``agc_target`` 600, 1,000 and 1,500), no Doppler (seed 111). Input
       samples come 2 to 4 clocks apart, mostly 2. Each window's input is
       zero for 130 samples from its start, then a square wave of +-30,000
       on both rails with a half period of 20 to 80 samples, Q a quarter
       period ahead of I
     - Every acquisition field of the three status records against the
       exact acquisition model on the window samples of a bit-exact front-end
       model with the AGC's update timing. The model's gain must reach
       2^20 - 1 before the square wave, and in every window the model must
       clamp a negative gain sum to 256 at least once within the window's
       first 2P samples
   * - ``top_fe_agc_restart``
     - Two windows on continuous noise of 1,000 rms per rail, samples 2 to 4
       clocks apart (seed 112). The first (R = 1, ``agc_target`` 20,
       ``agc_shift`` 3) closes in the clock of the second's start. The
       second has R = 2, the halfband off, ``cic_gain`` 16,384, only the
       FIR's centre tap, ``agc_target`` 349 and ``agc_shift`` 3, and starts
       on a sample chosen so that the first run's last output leaves after
       the start and 5 clocks or fewer ahead of the second run's first output
     - Every acquisition field of both status records against the exact
       models as above, where the second run's gain starts at unity and
       moves only by its own outputs. In the model that old output must
       leave between the start and the new run's first output, with a level
       at least 100 away from the new target
   * - ``top_tim_midpoint_three``
     - Twelve noise-only windows (seed 111) at R = 2 without the halfband,
       with 20,000 rms of input noise per rail, so that the CIC and FIR
       stages clip and most 12-bit output values lie at the rails. The AGC
       is held, TIM_KP is 65,535 with shift 0, ``cfar_alpha`` is 1 and every
       modcod entry of page 0 is valid with one or two codewords, so every
       window is detected and runs through the timing unit while the noise
       drives P_k toward and below one sample, where its floor holds it and
       a midpoint falls on the sample of the next on-time instant
     - The bound checkers, among them the timing unit's midpoint checks,
       every status and frame record in order, the acquisition fields
       against the exact window and acquisition models, ``detect`` set with
       the no detection, empty entry, window cut, overrun, missed,
       configuration error and QPSK in PM flags clear and no dropped
       samples, frames equal to the codewords of the decoded modcod entry,
       ``tim_rate`` within the integrator's clamp, and the status, detected
       and frame counters. At least half of the model's output values must
       lie at the rails. The modcod index, ``truncated``, ``slip`` and the
       loop results are left to the design. The test does not count the
       periods that take the floor, because the interpolator is specified
       only to 1 LSB, and at this loop gain such a difference moves every
       later instant, so a model's count is not the unit's.
       ``tim_midpoint_three`` counts them at the unit

   * - ``top_pm_window_rule``
     - Four profiles: PSK with N = 16 in CARRIER and W = 32, PM at the
       window limit (N = 4, W = 32), PM one chip below it (N = 4, W = 31)
       and PM 8 chips below it (N = 5, W = 32). A PM burst at the limit,
       an entry on each invalid profile (one starting inside the PM burst's
       window, one whose start has passed), a PSK burst, then the second
       invalid profile rewritten as N = 16, W = 32 for one more entry
       (see Profile check and truncated bursts below)
     - Both bursts decoded with every record, three status records with
       ``config error`` alone and every acquisition and chain field zero,
       the PM burst's window not cut, SCHED_CONS, the opened, missed,
       detected, status, frame, CRC fail, parity fail and dropped counters,
       PAGE0_INFLIGHT, IRQ WIN_CUT and MISSED clear
   * - ``top_truncated_psk``
     - Four QPSK bursts of three ``r12_k1024`` codewords at Es/N0 6 dB,
       whose entries end the window in the second codeword's payload, just
       after and just before the first codeword's last payload symbol, and
       in the header, then a fifth that ends in the header and whose header
       names the unwritten modcod index 9
     - Every frame record's ``truncated`` against the model, the status
       record's ``truncated``, every record, the fifth burst's status record
       with ``empty entry`` and no frame, the frame, status, opened, CRC
       fail and parity fail counters
   * - ``top_truncated_pm``
     - One PM burst at N = 2 of three codewords of the small PM code, whose
       window ends in the second codeword's unique word
     - The same checks, the two erased codewords against the model's decode
       of zero LLRs
   * - ``top_win_cut_samples``
     - A profile with the AGC held and entries without Doppler. Window A
       (N = 2,000) is cut 300 clocks after its open by window B, which holds
       a burst. Window C (N = 2,000) is cut by D one clock before its own
       close, and E starts in the clock of D's close
     - Every acquisition field of the five status records against the exact
       models on the samples each window holds (A and C up to the cut, the
       others up to their close), ``window cut`` on A and C only, B decoded,
       IRQ WIN_CUT after each cut and clear after E's start, CNT_OPENED
   * - ``top_win_cut_queue_full``
     - Window 0 (N = 2,000) 400 clocks ahead, seven configuration errors that
       fill the window queue behind it, and entry 8 starting 300 to 600
       clocks into window 0 (N = 300), which finds the queue full at its
       open. Run with the input idle, then again with it running
     - Window 0 ended at the cut with ``window cut`` and the exact
       acquisition fields, seven records with ``config error`` and one with
       ``missed``, in order, then SCHED_CONS, CNT_MISSED, CNT_OPENED,
       CNT_STATUS, PAGE0_INFLIGHT 0, STATUS 0, IRQ WIN_CUT and MISSED. A
       hang ends at the watchdog
   * - ``top_entry_start_below_lead``
     - Nine entries with S + W from 0 to 3 in every split of S and
       CMB_WIN_DELAY, N from 4 to 2,000, each committed alone with the
       counter near 40,000. The first seven are taken while a noise window is
       open, and the last two once it has left the window queue. Then a PPS
       load of 0, six such entries with no window open, and one window
       scheduled after them
     - Every such entry missed with zero acquisition fields, STATUS
       window_open clear after each one taken with no window open, the open
       window's exact acquisition fields (so it was not cut), the later
       window's exact fields on the present samples, CNT_MISSED,
       CNT_OPENED, IRQ WIN_CUT clear
   * - ``top_win_cut_random_1`` to ``_4``
     - Ten commits of 6 to 16 entries each (seeds 91 to 94), with the input
       idle or running noise and a random CMB_WIN_DELAY per commit. Entries
       have random S and N (4 to 4,500 clocks), profiles 0 to 2 that differ
       only in the group delay, and configuration errors by profile 3
       (invalid) or N below 4. Most starts fall inside the open window, in
       its last 3 clocks, at its close or just after it, and some at
       exactly the head clock plus 7 or 8. Half the commits keep the starts
       close, so the acquisitions back up and the window queue fills
     - One status record per entry in entry order, ``window cut`` exactly
       where the next start falls between the window's open and close,
       ``missed`` where the start had passed or the queue was full at the
       open, ``config error``, the exact acquisition fields of every window
       on its samples up to the cut or close, IRQ WIN_CUT read and cleared
       after every start, all records within a bound, STATUS idle,
       PAGE0_INFLIGHT 0, the opened, missed, detected and status counters
       after every commit

The random window test decides whether each descriptor finds a free place
from bounds on the clock at which the queue frees it. The lower bound comes
from the acquisition time (Acquisition, section "Acquisition time"), which
is exact, and from acquisition running one job at a time. The specification
gives no figure for the replay and hand-over of a burst, so the upper bound
adds 300 clocks to each acquisition, 600 to each replay (3,000 more when the
window is detected or its end is not yet planned) and 300 to each skipped
entry. The plan moves any start whose decision would fall between the
bounds. A block that frees places later than this fails the test, although
the specification would allow it.

The long bursts use a symbol-rate error of at most 2 ppm. A window may
be longer than the capture ring, because the replay releases each word once
it has read it (Capture ring, section Release). A replay that falls more than
two words short of a whole ring behind the front end overruns (Capture ring,
section Windows longer than the ring). ``top_long_burst_ring8k`` shows
this at the top level.

.. list-table:: Measured by ``make test``, two runs each with two jobs on a shared machine
   :header-rows: 1

   * - Test
     - Status record read, simulator / Verilator
     - Run time, simulator
     - Run time, Verilator
   * - ``top_long_burst`` (seed 21)
     - clock 787,912 / 787,907
     - 34 to 50 s
     - 43 to 67 s
   * - ``top_long_burst_63`` (seed 22)
     - clock 938,973 / 938,748
     - 40 to 71 s
     - 45 to 73 s

Every frame of both bursts had CRC and parity ok under both simulators, and
the status records counted 40 and 63 frames. The cycle watchdogs are set at
1,500,000 and 1,600,000 clocks.

Front-end clamps
~~~~~~~~~~~~~~~~

``top_fe_saturation`` drives the front end's 18-bit rails into their clamps
and checks the bursts at the ports against the model with its clamps. At
R = 3 the CIC has a gain of 243, so the shift of 2 leaves the rail after the
shift clamping on the peaks of signal and noise. The gain of 40,000 (1.22)
clamps more after it, and the FIR's DC gain of 1.35 and the halfband's DC gain
of just above 1 carry the clamped runs on to the next two clamps. QPSK keeps
its decisions through such clipping, so both bursts still decode.

.. list-table:: Share of rail values clamped in the model, ``make test`` (test ``top_fe_saturation``), bursts 0 and 1
   :header-rows: 1

   * - Stage
     - Simulator
     - Verilator
   * - CIC shift
     - 1.22%, 1.20%
     - 1.21%, 1.35%
   * - CIC gain
     - 4.87%, 4.74%
     - 4.86%, 5.01%
   * - FIR
     - 9.65%, 9.49%
     - 9.51%, 9.78%
   * - Halfband
     - 6.17%, 5.87%
     - 6.14%, 6.26%

The fewest values at one clamp of one burst were 45 under the simulator and
53 under Verilator, both at the CIC shift, against the 20 that the test
requires. The block's preamble estimates were 5.49 and 5.17 dB under the
simulator and 5.53 and 5.13 dB under Verilator, against 5.92 and 5.65 dB and
5.81 and 5.32 dB sent over the same symbols. The run took 3.3 s under the
simulator and 7.5 s under Verilator, after a Verilator build of 77 s. With the
positive limit raised by one to 131,072, outside the 18-bit range (a
deliberate test bug applied to a copy of the design), the test fails under
both simulators on the parity of three or all four codewords and on the
preamble estimate (1.3 to 1.6 dB).

The 1e6-symbol burst
~~~~~~~~~~~~~~~~~~~~

``top_burst_1e6_symbols`` sends the longest burst that a modcod entry allows
through the whole block: 31 codewords of ``r12_k16384`` in BPSK after a
1,024-symbol preamble, 1,018,944 symbols at 25 Msym/s from 100 Msps, at
Es/N0 0 dB (Eb/N0 3 dB). The residual Doppler rate after the front end's NCO
is 1e-7 cycles per symbol squared, so the residual carrier moves from 0.0014
to 0.103 cycles per symbol over the burst. No symbol-rate error is drawn. The
window is 17,323,544 clocks long, so the test runs outside CI, under
Verilator alone, with ``make test-long`` (seed 31). It checks that the model
decodes every codeword, every frame record against the model, the status
record (locked, no slip) and the frame, status, CRC fail, parity fail and
overrun counters.

The profile programs ``llr_scale`` = 40 and M2M4 blocks of 1,024 symbols
(``m2m4_log2`` = 10). The test used to run at 2 dB, because at 0 dB the
model's own decoder left codewords with parity unmet. That came from the LLR
scale, through the way the 6-bit decoder treats the code's degree-1 parity
bits, and not from the model's loops or the generator. With the
testbench's default ``llr_scale`` of 16 the model left 8 of the 31
codewords of seed 31 with parity unmet after 25 iterations, each with its
information bits right, and with 40 it decoded all 31. The floating-point
decoder of ``make code-fer`` decodes r12_k16384 at this Eb/N0 without a
failure in 1,000 frames, while the 6-bit decoder with ideal gains shows the
same kind of failure at ``llr_scale`` 16 (Shipped codes, section Decoding
performance). The model's chain costs little here: its preamble estimate
was -0.40 dB against -0.06 dB realized over the same symbols, and it needed
8.0 iterations per codeword against 7.4 for ideal LLRs.

The first run at 0 dB with ``llr_scale`` = 40 kept the profile's 128-symbol
M2M4 blocks. The block crossed the whole burst locked and without a slip,
and all 31 frames had CRC ok, but codewords 6, 7, 12 and 27 ended with
parity unmet in the block while the model decoded them. From block 2 on the
demapper takes the payload gain from the M2M4 estimate two blocks back,
which over 128 symbols is noisy at 0 dB, while the model then kept the
preamble's gain for the whole payload (it now follows the demapper's rule,
see Limitations). With such gains the
6-bit decoder of ``make code-fer`` left 51 of 700 codewords with parity unmet,
against 11 of 1,000 with the ideal gain or with 1,024-symbol blocks.

.. list-table:: Measured by ``make test-long`` under Verilator on a shared machine
   :header-rows: 1

   * - Run
     - Result
     - Wall time (CPU time)
   * - ``llr_scale`` 40, 128-symbol M2M4 blocks
     - failed: 4 of 31 frames with parity unmet in the block and decoded by
       the model, CNT_PARITY_FAIL 4, every other check passed, locked,
       0 slips, status record at clock 17,386,240 (22,696 clocks after the
       window's end)
     - 1,471 s (563 s)
   * - ``llr_scale`` 40, 1,024-symbol M2M4 blocks (the listed test)
     - passed with 597 checks: all 31 frames with parity and CRC ok as the
       model predicts, every counter as expected, locked, 0 slips, status
       record at clock 17,382,302 (18,758 clocks after the window's end)
     - 1,019 s (521 s)

The passing run still rests on chance to some degree. At the decoder's
reset normalization of 12 about one codeword in 100 ends with parity unmet
at this Eb/N0 even with ideal gains, so roughly three seeds in ten would
fail on it (listed as a known issue). The model alone (``+model_only``, the
test's other arguments unchanged, under Verilator) decoded all 31 codewords
at seeds 34 to 37 and left 2 at seed 32 and 3 at seed 33 with parity unmet
after 25 iterations, each with its information bits right. Its other
codewords took 6 to 15 iterations.

Resets
------

The specification defines three resets: ``rst_n``, the receive reset
started by CTRL.rx_reset, and the DMA reset started by CTRL.dma_reset. The
testbench models the receive path's reset from both ``rst_n`` and the CTRL
writes it sees on the register port: it is low while ``rst_n`` is low, in
the first clock after it, and in the 16 clocks after the clock e of a
CTRL.rx_reset write. Concurrent assertions in ``bdg_top_tb`` then check, in
every top-level test and from the first clock edge on:

* ``s_axis_iq_tready`` equals the modelled receive path reset, so a sample
  is refused exactly while the path is in reset;
* every ready and valid output of the register port is low while ``rst_n``
  is low;
* ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low while
  ``rst_n`` is low, and ``m_axi_bready`` is high whenever ``rst_n`` is
  high.

The units of the chain take ``rx_rst_n`` as their reset, and so do their
bound checkers, so a handshake between two of them that the receive reset
cuts is not checked from clock e + 1 on. Control and the DMA run on
``rst_n``. Their checkers' holds on the descriptor port (``a_desc_stable``)
and the record port (``rec_held``) are disabled while ``rx_rst_n`` is low,
because control withdraws an offered descriptor and the output unit drops a
held record there. Control's code table request and modcod port need no such
exception: control holds its request through the reset, which the decoder
does not accept while in reset, and answers every modcod request two clocks
later whatever the demapper does.

Checker assertions across the receive reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers and binds were read against the resets each link takes in
the specification. The chain's checkers (``bdg_fe_chk``, ``bdg_cap_chk``,
``bdg_cap_reader_chk``, ``bdg_acq_chk``, ``bdg_tim_chk``,
``bdg_tim_pattern_chk``, ``bdg_pll_chk``, ``bdg_dmp_chk``, ``bdg_llr_chk``,
``bdg_ldp_chk``, ``bdg_out_chk``, ``bdg_cmb_in_chk``, ``bdg_cmb_be_chk``,
``bdg_cmb_events_chk`` and the formal checkers bound with them) are bound
with their unit's reset, which the top ties to ``rx_rst_n``. Every
assertion and counter in them is therefore off and cleared on both sides
of a link between two chain units, which the receive reset clears on both
sides. The links that cross into control or the DMA are listed below.

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertion
     - Link
     - Disabled by
     - Verdict
   * - ``bdg_ctl_chk``
     - ``a_desc_stable``
     - window descriptor
     - ``rst_n`` or ``rx_rst_n``
     - correct, control withdraws the descriptor from clock e + 1
   * - ``bdg_ctl_chk``
     - ``a_desc_not_in_reset``, ``a_open_with_take``
     - window descriptor, front-end events
     - ``rst_n``
     - correct, both must hold through the receive reset
   * - ``bdg_ctl_chk``
     - ``a_code_held``
     - code table port
     - ``rst_n``
     - correct, control holds its request through the reset
   * - ``bdg_ctl_chk``
     - ``a_modcod_latency``, ``a_modcod_no_stray``
     - modcod port
     - ``rst_n``
     - correct, control answers two clocks after every request
   * - ``bdg_dma_chk``
     - ``rec_held``
     - record port
     - ``rst_n`` or ``rx_rst_n``
     - correct, the output unit drops a held record in the reset
   * - ``bdg_dma_chk``
     - ``closed_in_rx_reset``
     - record port
     - ``rst_n``
     - correct, ``ready`` must be low in the receive reset
   * - ``bdg_dma_fv_chk``
     - ring and buffer rules
     - AXI write port
     - ``rst_n``
     - correct, the DMA is not cleared by the receive reset

The DMA's rule that the record port stays closed until a dropped record's
responses have come back has no checker assertion (known issue
``dma_rx_reset_port_closed``). No checker was changed
and no test was run for this table.

``top_rx_reset_random`` catches a checker that forbids what the receive reset
does. Each of the two deliberate test bugs below was applied to a copy of the
tree, never to the product, and the three seeds were run on it.

.. list-table:: Deliberate test bugs in a copy of the checkers
   :header-rows: 1

   * - Test bug
     - Simulator, seeds 91 to 93
     - Verilator, seed 91
   * - ``rec_held`` of ``bdg_dma_chk`` disabled by ``rst_n`` alone
     - fails at 4, 5 and 4 resets
     - fails at 4 resets
   * - ``a_desc_stable`` of ``bdg_ctl_chk`` disabled by ``rst_n`` alone
     - fails at 3, 2 and 3 resets
     - fails at 3 resets

Each count equals the resets at which the test's link monitor saw that link
held in clock e.

.. list-table::
   :header-rows: 1

   * - Reset
     - Alone, under traffic
     - Access in the first clock after it
   * - ``rst_n``
     - ``top_rst_mid_traffic``
     - register write and read, a sample (refused, as the receive path
       leaves reset one clock later) and the next two samples,
       ``m_axi_bready``
   * - CTRL.rx_reset
     - ``top_rx_reset_mid_traffic``, ``top_rx_reset_decoding``,
       ``top_rx_reset``, ``top_rx_reset_record_held`` and its two variants,
       ``top_rx_reset_random_1`` to ``_3``
     - a sample, code table accesses that waited in the reset, and a
       register write and read
   * - CTRL.dma_reset
     - ``top_dma_reset_mid_traffic``, ``top_dma_reset_rewrite``
     - none, because the specification gives no clock for the first AW
       after ``reset_done``. The test checks that AWs resume and every
       record is written once.

The specification gives no length for a DMA reset, so the rewrite test takes
the length L of a lone write's request with the DMA idle, and holds the
second reset of a write at its end to end within 2L + 2 clocks of that write.

The DMA reset test under traffic allows the DMA two clocks from the CTRL write's clock e
before it must stop presenting new AWs, for the request's register and the
order in which the testbench samples. The code table accesses that wait in
the receive reset may take up to 10 clocks after it, an allowance of the
testbench for control's own latency.

The random test's modcod entries and their Es/N0 ranges (hundredths of a
dB) are these. A draw outside the drawn entry's range, or with a
symbol-rate error that drifts more than 0.13 symbol over the burst, is
drawn again.

.. list-table::
   :header-rows: 1

   * - Code
     - Modulation, codewords
     - Es/N0
   * - ``r12_k1024``
     - BPSK 2, QPSK 3
     - 500 to 800, 600 to 850
   * - ``r23_k1024``
     - QPSK 2, BPSK 1
     - 700 to 900, 500 to 800
   * - ``r45_k1024``
     - QPSK 2, BPSK 2
     - 750 to 950, 550 to 800
   * - ``r12_k4096``
     - QPSK 1, BPSK 1
     - 600 to 850, 500 to 800
   * - ``r23_k4096``
     - QPSK 1
     - 700 to 900
   * - ``r45_k4096``
     - BPSK 1, QPSK 2
     - 550 to 800, 750 to 950
   * - ``r45_k16384``
     - QPSK 1
     - 750 to 950

Acquisition corner cases
------------------------

``top_acq_bin_edge`` and ``top_acq_search_limit`` put the requirements'
carrier corner cases through the whole chain. They use the reference mode
with a 512-symbol preamble, so the 64 segments fill the 64-point FFT and
there is no zero padding. A carrier on a bin edge then loses the full
3.9 dB and lands between two cells of equal mean, which is the hardest edge
for the detector and the interpolation. Each burst gets its residual carrier
exactly (in thousandths of a bin) and no residual rate.

The model runs the same search on the same samples. Its CFAR statistic
(``C x peak / (alpha x (S - E))``) must be at least 2 for a burst that must
be detected and at most 0.8 for one that must not, so the outcome is not
left to the small differences between the model's front end and the
block's. In the runs of ``make test`` it was 8.0 to 9.3 for the bin edges,
14.6 to 19.5 inside the limit and 0.46 to 0.50 past it, over both
simulators, which draw different bursts.

A carrier inside the limit by 0.3 bin peaks in the last searched bin, and
its upper frequency neighbour is missing, so the interpolation can only
pull the estimate inwards. The block reported 7.94 to 7.96 bins for carriers
of 7.7 bins on either side. A carrier
one whole bin past the limit puts the last searched bin on the first null
of the preamble's spectrum, so only noise reaches the searched cells and
the block must report no detection. Note that a carrier between these two,
for example half a bin past the limit, still puts a strong main lobe into
the last searched bin. The CFAR test then detects it there with a frequency
error of about a bin, as specified, so that case cannot be held to no
detection and is not in the test. With the two-fold zero padding of the
reference profile the null falls two bins past the limit, and the first
sidelobe of the segment spectrum, 13.5 dB below the peak, still reaches the
bin before it, so a strong burst is detected there too.

The block's ``acq.freq`` of every record in these two tests, detected or
not, must lie within 0.05 bin of the model's search on the same samples.
The scoreboard's 0.5 bin is not enough here, because on a bin edge a search
that reports the peak bin without interpolation is only 0.5 bin off. Under
the simulator the block was 0.0004 to 0.0037 bin from the model over the six
bursts. Both put the bin-edge carriers at 4.38 and -2.48 bins, since a
parabola through a sinc-shaped peak does not reach the edge. A copy of the
model that skips the interpolation at the bin limit fails the check on the
+7.7-bin burst (8.0 bins against the block's 7.94).

Profile check and truncated bursts
----------------------------------

The model checks a profile with the rules of Registers, section "Profile
window", the PM window of at least 8 N chips among them, and
``top_pm_window_rule`` takes the ``config error`` it expects for each entry
from that check. W is a multiple of 32 and 8 N a multiple of 8, so no
profile can fail the window rule alone by a single chip. One chip below the
limit is W = 31 at N = 4, which the block must refuse for both reasons, and
the nearest window that fails the window rule alone is 8 chips short, at
N = 5 with W = 32. The test then rewrites that profile as N = 16 with
W = 32, the narrow window measured in Acquisition, section "Choosing the
window". At the limit, N = 4 with W = 32 carries a burst that must decode,
and ``top_pm_n8`` and ``top_pm_n16`` run at W = 8 N too (64 and 128 chips).
The PSK profile of the test has N = 16 in CARRIER with W = 32, so a block
that applied the rule in the PSK mode would refuse it.

A configuration error must look the same wherever its entry sits. The
entry that starts inside the PM burst's window must not cut it, and the one
whose start has already passed must carry ``config error`` and not
``missed``. Every field of these status records that comes from acquisition
or the chain must be zero.

The truncation tests end a window at the instant of a chosen burst symbol,
through the entry's length, because window sample 0 is the input at the
entry's start once the group delay is counted. The block's symbols stop one
or two symbols before that instant, since the interpolator needs the samples
after it. The model therefore erases the LLRs from 4 symbols before the
instant on, and the test fails unless the flags that the specification's rule
gives stay the same for every first missing symbol from 4 before to 2 after
the instant. A codeword is flagged when its last payload symbol is missing,
so a window that ends in a unique word flags the codeword that the unique
word starts.

.. list-table:: Window ends of the truncation tests
   :header-rows: 1

   * - Test, burst
     - Window ends at the instant of symbol
     - ``truncated`` of codewords 0, 1, 2
   * - ``top_truncated_psk``, 0
     - 2,048, the middle of codeword 1's payload
     - 0, 1, 1
   * - ``top_truncated_psk``, 1
     - 1,480, 8 symbols into codeword 1's unique word
     - 0, 1, 1
   * - ``top_truncated_psk``, 2
     - 1,466, 6 symbols before codeword 0's last payload symbol (1,471)
     - 1, 1, 1
   * - ``top_truncated_psk``, 3
     - 368, 16 symbols before the end of the header
     - 1, 1, 1
   * - ``top_truncated_psk``, 4
     - 368, the same, with the header naming an empty entry
     - no frame record, ``empty entry`` and ``truncated`` set
   * - ``top_truncated_pm``, 0
     - 800, the middle of codeword 1's unique word
     - 0, 1, 1

A codeword that gets no LLR at all is decoded from zeros, which the decoder
takes to the all-zero word after one iteration. Its frame record therefore
has parity ok with CRC failed, in the model and in the block, as Frame and
status records, section "Frame record", states.

.. list-table:: Measured by ``dv/run_tests.py --test NAME --sim both --jobs 2``, the runner of ``make test``, on a shared machine (two to five runs each)
   :header-rows: 1

   * - Test
     - Checks
     - Run time, simulator
     - Run time, Verilator
   * - ``top_pm_window_rule``
     - 207
     - 9.9 to 23.8 s
     - 7.2 to 23.3 s
   * - ``top_truncated_psk``
     - 346
     - 13.5 to 18.1 s
     - 13.1 to 20.8 s
   * - ``top_truncated_pm``
     - 91
     - 8.3 to 11.8 s
     - 2.4 to 5.7 s

All three passed under both simulators. In ``top_truncated_psk`` the
half-erased codeword 1 of burst 0 failed parity at the cap of 25 iterations
in the model, and the block's record matched it, while codeword 0 of
burst 2, with its last payload symbols erased, still decoded with CRC ok.
The tests were also run on the design as it was before the control unit
checked the window rule and before the LLR path flagged codewords. There the
entries on N = 5 and on N = 16 with W = 32 came out as a missed entry and as
a window without detection, and every erased codeword's record had
``truncated`` clear, so both tests failed under both simulators.

Sustained throughput
--------------------

``top_throughput`` measures the requirements' throughput target. The bursts
have 21,760 symbols each (1,024 preamble, 128 header, and two codewords of
64 unique-word and 10,240 payload symbols), so with the timing window and the
guard a burst takes about 187,000 clocks of air and the eight take about 1.5
million. The schedule is laid out before the run. Each window is as long as
the timing window, the burst and 24 symbols of tail, and the next window
starts 256 symbols after the burst's last symbol, which leaves at least 160
symbols between one window's close and the next one's start, so no window is
cut. The testbench checks this for every burst while planning.

A monitor on the DMA's write channel takes the clock of the last data beat of
every status record. We call the time from the end of a burst's last symbol
at the input port (its arrival plus 21,760 symbol periods) to that clock the
burst's lag, and the lag of the last burst the time from the last sample to
the last record. The test allows a drain margin of
32,697 clocks (about 77 us) for every burst, not only the last:

* 28,625 clocks for the last codeword decoded at the cap of 25 iterations, at
  the 1,145 clocks per iteration of ``r45_k16384`` (Shipped codes, section
  Decoder time), because that codeword cannot start before the last symbol;
* 72 clocks for the decoder's table scan (code_len + 4);
* 4,000 clocks for the front-end group delay (119 clocks), the replay, the
  output unit, and the DMA of the 2,080-byte frame record and the 64-byte
  status record.

A chain that cannot keep up shows as a lag that grows from burst to burst
until the capture ring overruns, so the check on every burst and the
overrun checks catch it before the last burst. The bursts differ between
the two simulators, because their ``randomize()`` does.

.. list-table:: Measured by ``make test`` (``top_throughput``, seed 13)
   :header-rows: 1

   * - Figure
     - Simulator
     - Verilator
   * - Status records, frame records
     - 8, 16
     - 8, 16
   * - Frames with CRC and parity ok
     - 16
     - 16
   * - Dropped samples (CNT_OVERRUN), missed or cut windows
     - 0, 0
     - 0, 0
   * - Input valid over the air time
     - 47.1%
     - 47.1%
   * - Decoder iterations, min / mean / max
     - 4 / 4.38 / 5
     - 4 / 4.62 / 5
   * - Last sample to last record
     - 5,357 clocks (12.6 us)
     - 5,349 clocks (12.6 us)
   * - Largest lag of a burst
     - 6,498 clocks
     - 6,499 clocks
   * - Run, first window start to last record
     - 1,503,259 clocks for 1,497,902 of air
     - 1,503,323 clocks for 1,497,974 of air
   * - Run time of the test, over three runs on a loaded machine
     - 22 to 36 s
     - 31 to 49 s

The lag is about 770 clocks plus 1,145 clocks per iteration of the burst's
last codeword (5,350 clocks after 4 iterations, 6,495 after 5), so the chain
adds no backlog from one burst to the next.

``top_throughput_cap`` runs the same schedule with every codeword at the cap.
The preamble, header and unique words are sent as usual, but the payload
symbols of each codeword are random QPSK symbols drawn after the codeword was
built. At 9 dB the LLRs are strong and point away from every codeword, so the
decoder runs 25 iterations and ends with parity failed, and the frame is
written with both flags clear. The model decodes its own LLRs of the same
samples and must reach the same outcome on every codeword. Its CRC verdict
comes from its decoded bits after derandomization. Because a failed decode
stops at the cap by the stopping rule, the model's iteration count is exact
here, and every frame record must carry it. The drain margin is the one
above, which was computed for this case.

.. list-table:: Measured by ``make test`` (``top_throughput_cap``, seed 21)
   :header-rows: 1

   * - Figure
     - Simulator
     - Verilator
   * - Status records, frame records
     - 8, 16
     - 8, 16
   * - Frames with parity and CRC failed, as the model predicts
     - 16
     - 16
   * - Dropped samples (CNT_OVERRUN), missed or cut windows
     - 0, 0
     - 0, 0
   * - Decoder iterations, min / mean / max
     - 25 / 25 / 25
     - 25 / 25 / 25
   * - Last sample to last record
     - 29,402 clocks (69.2 us)
     - 29,407 clocks (69.2 us)
   * - Largest lag of a burst
     - 29,406 clocks
     - 29,407 clocks
   * - Run, first window start to last record
     - 1,526,793 clocks for 1,497,391 of air
     - 1,526,538 clocks for 1,497,131 of air
   * - Run time of the test, over three runs on a loaded machine
     - 85 to 122 s
     - 143 to 244 s

Every burst's lag was between 29,385 and 29,407 clocks, which is the 770
clocks of ``top_throughput`` plus 25 iterations of 1,145 clocks (29,395), so
at the cap too the chain adds no backlog from one burst to the next. The
largest lag is 3,290 clocks inside the drain margin.

Cover points
------------

Every cover point of the test plan is a covergroup bin, sampled where a
testbench sees the event: in the host and scoreboard for records, at the
top-level ports for resets and input gaps, and at a unit's ports where only
that unit's tests reach the case. The covergroups sit in files of their own
(``dv/common/bdg_tb_cover.svh`` and a ``bdg_<unit>_cover.sv`` bound into each
testbench that samples one). Under Verilator the hits are read from each
test's coverage data file (``--coverage-user``), where a bin is named
``group.point.bin``. ``make coverage`` sums them over every Verilator test and
fails on a bin that no test hits, unless ``dv/known_issues.list`` carries it
as ``cover.group.point.bin`` with its reason. It also fails when a covergroup
of ``dv/`` has no data at all, or a listed bin does not exist.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Cover point
     - Sampled
     - Hit when
   * - ``bdg_frame_cg.code``, one bin per shipped code and modulation
       (``bpsk_r12_k1024`` to ``qpsk_r45_k16384``)
     - top, each frame record compared
     - the frame decoded with CRC and parity ok, for each of the nine codes in
       BPSK and in QPSK
   * - ``bdg_frame_cg.iterations_at_cap``, ``bdg_frame_cg.early_termination``
     - top, each frame record compared
     - the frame took the iteration cap, or stopped below it with parity ok
   * - ``bdg_status_cg.<flag>.set`` for ``missed``, ``config_err``,
       ``win_cut``, ``overrun``, ``no_detect``, ``empty_entry``,
       ``truncated`` and ``slip``
     - top, each status record
     - the flag is set
   * - ``bdg_status_cg.frames``
     - top, each status record
     - no frame, one, and 2 to 63 frames
   * - ``bdg_status_cg.crc_fail``, ``bdg_status_cg.parity_fail``
     - top, each status record
     - a frame of the burst failed its CRC or its parity check
   * - ``bdg_status_cg.offset_bin_edge``
     - top, each status record
     - the burst's residual offset is within 0.01 bin of a half bin
       (0.49 to 0.51 bin modulo one bin)
   * - ``bdg_status_cg.offset_search_limit``
     - top, each status record
     - the offset lies in the outermost bin searched, at least the bin limit
       less half a bin
   * - ``bdg_capture_cg.burst_across_wrap``
     - top, ``top_ring_wrap`` once its records are checked
     - a window was stored across the end of the capture ring
   * - ``bdg_top_reset_cg.rst_n_mid_traffic``
     - top ports
     - ``rst_n`` falls while the DMA port has a record in flight (AW or W
       valid, or a response outstanding) and a sample was taken within 64
       clocks
   * - ``bdg_top_reset_cg.rst_n_first_clock_register``,
       ``bdg_top_reset_cg.rst_n_first_clock_sample``
     - top ports
     - a register access or a sample is presented in the first clock with
       ``rst_n`` high
   * - ``bdg_top_reset_cg.rx_reset_mid_traffic``
     - top ports
     - ``s_axis_iq_tready`` falls with ``rst_n`` high (a receive reset)
       within 64 clocks of a sample
   * - ``bdg_top_reset_cg.rx_reset_first_clock_sample``
     - top ports
     - a sample is presented in the first clock of ``s_axis_iq_tready`` high
       after a receive reset
   * - ``bdg_top_reset_cg.dma_reset_mid_traffic``
     - top ports
     - a CTRL write with ``dma_reset`` is taken while the DMA port has a
       record in flight
   * - ``bdg_top_input_cg.valid_gap``
     - top ports
     - 16 clocks or more without a sample, then samples in four
       back-to-back clocks
   * - ``bdg_acq_cg.preamble_length`` (256, 8,192),
       ``bdg_acq_cg.segment_length`` (8, 64), ``bdg_acq_cg.fft_size``
       (64 to 1,024)
     - acquisition unit, each result that is not a skip
     - the window was searched with that setting
   * - ``bdg_acq_cg.peak_first_hypothesis``,
       ``bdg_acq_cg.peak_last_hypothesis``
     - acquisition unit, each result that is not a skip
     - a detection at hypothesis 0, or at 2W - 1
   * - ``bdg_fe_cg.cic_ratio`` (1, 2,048)
     - front-end unit, each run start
     - the run decimates by R = 1, or by R = 2,048
   * - ``bdg_ldp_cg.iterations_one``, ``bdg_ldp_cg.iterations_at_cap``,
       ``bdg_ldp_cg.early_termination``
     - decoder unit, each codeword token out
     - one iteration, the cap, or parity ok below the cap
   * - ``bdg_dmp_cg.header_index`` (0, 63), ``bdg_dmp_cg.empty_entry``
     - demapper unit, modcod table reads
     - the header decoded to index 0 or 63, or named an entry without the
       valid bit
   * - ``bdg_dma_cg.write_response`` (``okay``, ``slverr``, ``decerr``)
     - DMA unit, each B handshake
     - the response was seen
   * - ``bdg_dma_cg.bursts_outstanding.eight``
     - DMA unit, each AW handshake
     - eight bursts are outstanding after it
   * - ``bdg_dma_cg.frame_ring_wrap``, ``bdg_dma_cg.status_ring_wrap``
     - DMA unit, each AW handshake
     - the burst starts at a lower offset of its ring than the previous one
   * - ``bdg_dma_cg.frame_tail_full``, ``bdg_dma_cg.status_tail_full``
     - DMA unit
     - a record's first beat has waited four clocks with nothing outstanding,
       so the issue pointer equals the head, and its length exceeds the free
       space before the host's tail
   * - ``bdg_dma_cg.rst_n_first_clock_record``,
       ``bdg_dma_cg.rx_reset_first_clock_record``,
       ``bdg_dma_cg.dma_reset_first_clock_record``
     - DMA unit
     - a record beat is presented in the first clock after the reset (for the
       DMA reset, the clock after ``reset_done``)

The DMA reset has no first-clock point at the top level, because the
specification gives no clock for the first AW after ``reset_done`` (see
Resets above).

Theory checks
-------------

Three scripts in ``dv/theory`` check the model against theory. Each builds
the model program ``bdg_model_check.sv`` with Verilator, runs it, and reads
what it writes under ``build/theory``. They are listed in
``dv/theory/tests.list``.

.. list-table::
   :header-rows: 1

   * - Script
     - Check
   * - ``crc_zlib.py``
     - 200 CRC vectors of the model (lengths 0 to 600 bytes) against
       ``zlib.crc32``.
   * - ``acq_detection.py``
     - The model's search on preamble symbols with AWGN at P = 1,024, L = 16,
       N = 128, W = 32 and 97 bins, at one sample per hypothesis step with
       ideal pulses. Noise cells have the mean 2 P sigma^2. At -18.5 dB the
       detection rate at a fixed threshold agrees with the noncentral
       chi-square prediction computed from each trial's exact noncentrality,
       and the false-alarm rate is within its bound. At -10 dB the model
       meets the requirements' targets: detection at least 95%, false alarms
       at most 1% on noise-only windows and RMS frequency error under a
       quarter bin, over 200 trials each, with the CFAR threshold set for a
       design false-alarm rate of 0.1%. Four more checks compute the front
       end's matched filter and halfband independently and confirm that
       Es/N0 at a symbol instant after them equals Es/N0 at the input, that
       noise one symbol apart is uncorrelated, and the correlation between
       the two samples of a symbol that the acquisition testbench expects.
   * - ``pll_jitter.py``
     - The model's carrier loop with the Costas detector at Es/N0 0 dB:
       RMS phase error within 20% of sqrt(Bn / (Es/N0) / S_L),
       S_L = 1 / (1 + 1 / (2 Es/N0)), with Bn computed from each loop's own
       gains. It runs a second-order and a third-order loop, and a
       floating-point copy of the carrier unit's loop equations with the
       8-symbol loop delay and the gains the loop harness loads. A
       third-order loop follows a ramp of 1e-7 cycles per symbol squared for
       1e6 symbols without a cycle slip.
   * - ``cmb_loop_jitter.py``
     - The combiner's phase loop as its back end specifies it, in NumPy. Its
       prediction of theta's RMS error at block ends comes from the SNR of a
       sub-block's R0 and the loop's impulse responses, with the detector's
       noise to first order in each term. The block's phase, referred to its
       centre, has the noise of the whole block, and the trend detector adds
       its own, cross products included. A Monte Carlo of the specified
       detector and loop on synthetic sub-block sums agrees within 20% at
       five operating points (sub-block SNR 10.7 to 43, K_b 1 to 16,
       frequency detector on and off, update lag up to 0.2 blocks). With
       ``--measured FILE`` the script checks a run's theta errors against
       the prediction, which the combiner's loop jitter target uses.

These are checks of the model. The targets on the design are measured by the
unit testbenches and the loop harness.

The combiner's reference classes (``bdg_tb_cmb_model.svh``, with the
two-antenna channel and port B source in ``bdg_tb_cmb_channel.svh``) follow
the combiner pages in their exact arithmetic: the delay and fringe models,
the lines, marks and alignment clock by clock, the Farrow and rotator
recipes, the back end's sums, lock test and loop steps, and the window
records. Their angles and magnitudes are exact where the back end's CORDIC
is specified to a tolerance. The testbench in ``dv/cmb_model`` checks them
against cases worked by hand (model products and wraps, Farrow at known
fractions, the rotator's quarter and eighth turns, the source table, the lock
and delay detectors on chosen pairs, the mark pairing rules and every
alignment error), then runs the channel through the line model with B late
by up to 3,000 samples with delay and fringe rates, in PSK and PM, with each
fault the channel can make, and closes the loop through the line and back
end models to check that the specified signs pull tau, theta and the fringe
rate in.

Continuous integration
----------------------

``.ci/run`` runs two lanes side by side on a clean clone. One lane runs
``make test`` and then ``make coverage``, the other ``make lint``,
``make elab``, ``make formal`` and ``make mutants``. A lane stops at its
first failing step. Every step writes its own log under ``build/ci``, the
logs are printed in step order once both lanes are done, and CI fails when
a step fails that ``dv/known_issues.list`` does not name. A test listed there
with a simulator (``top_cmb_two_rates[sim]``) is excused under that simulator
only, and a failure under the other one fails ``make test``. A test listed by
its name alone is excused under both.

``make test`` builds every Verilator model first, the top-level ones ahead,
because a test that waits on a build holds a worker, and then starts the
longest tests first. Its Verilator models carry coverage, and each Verilator
test leaves its coverage data and verdict beside its log. ``make coverage``
reuses them for every test whose model and arguments are unchanged and whose
run passed or is a known issue listed for Verilator, and runs the others, so
it also works alone.

A clean clone of the release, run as ``bash .ci/run`` with an empty home
folder and ``CI=true`` on the 8-core development machine, passed in 1,895 s
(31.6 minutes). A layout of one unit ran on the same machine for the whole
time, so an idle machine is somewhat faster. The requirements aim at half an
hour, which this run missed by 95 s. Each lane's steps took:

.. list-table:: Clean-clone ``.ci/run`` of the release, 8 cores, shared with one layout run
   :header-rows: 1

   * - Lane
     - Step
     - Time
     - Note
   * - tests
     - ``make test``
     - 1,865 s
     - 273 runs passed, 2 failed as listed known issues; the 17 Verilator
       models with coverage are built first
   * - tests
     - ``make coverage``
     - 10 s
     - every Verilator test's data reused, 71 of 73 cover points hit and
       the other 2 listed
   * - checks
     - ``make lint``
     - 62 s
     - Verilator, slang and the Verible format check
   * - checks
     - ``make elab``
     - 4 s
     -
   * - checks
     - ``make formal``
     - 1,030 s
     - 13 tasks and 10 planted faults, alongside ``make test``
   * - checks
     - ``make mutants``
     - 598 s
     - 32 rows and 2 equivalence proofs with four jobs

Before this change CI ran the two simulators' tests and then every Verilator
test again for coverage, one step after another, and took 40 minutes on a
clean clone.

Limitations
-----------

* ``top_throughput`` runs at 7 dB, where the model decodes every codeword,
  so the decoder stops after 4 or 5 iterations. ``top_throughput_cap`` runs
  every codeword to the cap, but on payloads that are no codeword, so a
  codeword that converges late (for example in iteration 24) is not
  simulated at the top rate.
* The throughput tests hold the symbol-rate error to 5 ppm, the long bursts
  to 2 ppm, and the random test's draws to 0.13 symbol of drift over a
  burst, limits that the model needed before it had a timing loop. The
  figures above were measured with them, so they stay until those runs are
  made again, and only the other tests (up to 50 ppm) drive a rate error of
  more than a few ppm through the block's timing loop.
* The arrival-time tolerance allows 0.1 sample for the difference between
  the block's fixed-point front end and the model's floating-point one. This
  is an allowance of the model, not a figure of the specification.
* The ring wrap and the overrun run on a reduced ring, so the default ring
  size is covered only by tests that never wrap it.
* The combiner tests run the front-end model once on the weighted sum of the
  two antennas' samples, so its clamps would act on the sum, while the block
  clamps each front end's rails before the combiner. ``top_cmb_end_to_end``
  clamps no value in the model, and no combiner test is meant to reach a
  clamp, so the difference is not exercised.
* ``top_fe_saturation`` reaches the clamps with one profile at R = 3. The
  clamps with R = 1, with the halfband off and in PM bursts are not driven at
  the top level.
* In ``top_rx_reset_random_3`` the second of the two bursts decoded after
  the resets fails its second codeword (25 iterations, CRC wrong) where the
  model decodes it in 3 iterations, and the block's carrier loop ends
  4.9e-4 cycles per symbol off the channel (2.803e-3 against 3.289e-3). The
  same seed run with no receive reset under traffic (``+rx_resets=0``) gives
  the same status record and the same failure, so those resets are not its
  cause. The failure follows the bursts that the simulator's ``randomize()``
  draws from seed 93, not the simulator: with those draws replayed
  (``+burst_draws_in``) Verilator fails the same way with the same log line
  for line, the carrier unit's ports (``dv/pll/trace.f``) are equal under the
  two simulators at every clock after the first reset, and the combiner's
  ports differ only where the simulator holds X in an unqualified field (no X
  under ``fe_valid``, ``win.valid`` or a loop update). Verilator's draws pass
  under the simulator. The test is listed for the simulator because only the
  simulator draws these bursts in CI. Why the loop loses this burst is not
  traced further.
* The 1e6-symbol burst runs outside CI, under Verilator alone and with one
  seed.
* The bursts of ``top_gaps_overrun`` that follow the first two are not
  predicted, because which of them overrun depends on the chain's buffering.
* The acquisition theory check uses ideal pulses at whole-sample timing
  offsets, so it does not cover the loss from fractional timing offsets.
* The model's LLR gains follow the formulas in floating point, while the
  demapper may be 1% off them, so a codeword close to its decode threshold can
  pass parity in one and fail in the other. The scoreboard has no allowance
  for this. It compares the parity flag exactly, and the tests run where the
  model decodes every codeword, except where a failure comes from a cycle
  slip, erased LLRs, a cap of one iteration or a payload that is no codeword.
  The model predicts the decode outcome, not the iteration count. At 0 dB the
  gain of a 128-symbol block swings widely, because the M2M4 estimate of Es
  comes near 0. ``top_burst_1e6_symbols`` (seed 31) run at 0 dB with
  ``llr_scale`` 16 and 128-symbol blocks gave gains from 0.05 to 2.9 times the
  preamble's, and 5 of its 31 codewords passed parity in only one of the two
  under Verilator, 3 in the block and 2 in the model. The simulator draws
  another burst from the same seed, and there 8 did, 6 in the block and 2 in
  the model. The test therefore programs 1,024-symbol blocks and ``llr_scale``
  40.
