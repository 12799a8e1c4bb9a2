Unit testbenches for acquisition and the decoder
================================================

Acquisition and the LDPC decoder have their own testbenches in ``dv/acq`` and
``dv/ldp``. Both are plain class-based SystemVerilog. Every expected value
comes from a bit-exact model written from the specification, and every test
runs under the simulator and under Verilator. The tests are listed in each
folder's ``tests.list`` and are run by ``make test``.

Decoder (dv/ldp)
----------------

The testbench takes the place of the LLR unit, the output unit and control.
It writes the code table over ``code_wr`` and keeps three bank models behind
the bank port. A bank model returns read data exactly two clocks after the
request, returns the old word for a read in the same clock as a write to that
word, ignores accesses while the decoder owns no bank, and flags any write
outside the words of the code being decoded. Tokens go in as START, one CW per
codeword and END, and the CW token offers ``iter_cap`` and ``norm`` while it
waits and random values after it is taken, so a decoder that samples them late
is caught.

The model (``bdg_ldpc_model``) runs the layered schedule and the stopping rule
of the specification bit for bit. After every ``release_bank`` handshake all
posteriors of the code's column blocks are compared with the model, and the
CW token that follows must carry the model's iteration count and parity flag.
START and END must leave unchanged and in order. The encoder
(``bdg_ldpc_encoder``) solves the parity column blocks by back substitution,
one layer with a single unknown block at a time, and checks every parity
check of the result. Both classes are shared with the top-level testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ldp_dr11
     - Two hand-made codes at Z = 64 and Z = 128, with and without a punctured
       column, where each degree 3 layer follows a degree 6 layer and starts on
       one of its columns. Random LLRs and noisy codewords.
   * - ldp_shipped
     - All nine shipped codes, random LLRs at a low cap and one noisy codeword
       each (encoder, BPSK over AWGN, 6-bit quantization at 8 steps per unit).
   * - ldp_early_term
     - A clean codeword, which must stop after one iteration, and a stored case
       with an iteration where every check holds but a hard decision changes,
       so decoding must run on.
   * - ldp_cap
     - Caps 0 (acts as 1), 1, 7 and 63, and normalization 0 and 15.
   * - ldp_back_to_back
     - Bursts of up to seven codewords through banks 0, 1, 2, 0 and so on,
       with random backpressure on ``out_tok``.
   * - ldp_random
     - Random block lower-triangular codes, settings, token gaps and
       backpressure.
   * - ldp_reset
     - A reset in mid-decode. A code table write and a START and CW are
       offered in the first clock after it. The write must be taken in that
       clock, and the codeword must decode with the table written before the
       reset.
   * - ldp_table
     - Code table reads, with the response exactly one clock after the read
       is taken.
   * - ldp_cycles
     - Every shipped code decoded at caps 2 and 4. Half the difference in
       decode time is printed as the clocks per iteration.
   * - ldp_fer_smoke
     - The frame error harness on ten frames. The full measurement runs with
       ``+test=fer +code=N +frames=F +esn0=X``.
   * - ldp_fer_target
     - The frame error harness on 800 frames of r12_k1024 at Es/N0 -0.9 dB,
       where the 6-bit decoder reaches FER 1e-2, at cap 25 and
       normalization 12.

Frame error rate
----------------

The requirements ask that the frame error rate of 1,024-bit rate-1/2 blocks at
25 iterations comes within 0.25 dB of the floating-point model at FER 1e-2.
We take the floating-point model to be the decoder's own algorithm without
quantization: the same layered schedule, normalization 0.75, stopping rule
and cap of 25, run in single precision on unquantized channel LLRs
(4 Es/N0 times the received value), with no saturation, magnitude cap or
truncation. The gap then measures what the 6-bit LLRs and the integer
arithmetic cost, which is what the requirement is about. Belief propagation
would add the min-sum loss itself and was not run.

``dv/theory/ldpc_fer.py`` decodes r12_k1024 with BPSK over AWGN both ways on
the same random codewords and noise. The 6-bit LLRs are those of the
demapper's BPSK formula with ideal estimates (A = 1, N0 = 1 / (Es/N0)) and
``llr_scale`` = 40, which is 8.1 steps per unit amplitude at the operating
point, close to the 8 steps of the decoder harness. Its fixed-point decoder is
written from the specification in NumPy, and on every run 100 frames at four
Eb/N0 values are also decoded by the SystemVerilog model
(``bdg_ldpc_model``), which must agree on the iteration count, the parity
flag and every posterior. Each point runs until both decoders have a given
number of frame errors, Eb/N0 at FER 1e-2 is interpolated linearly in log FER
between the two points around it, and the script fails if the gap is over
0.25 dB.

The run with ``--full`` (100 frame errors per decoder and point, at most
40,000 frames) gave these curves. It took 238 s, so ``make test`` runs the
script with its default of 40 frame errors and at most 12,000 frames.

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - Es/N0 (dB)
     - Frames
     - FER, 6-bit
     - FER, floating point
     - Mean iterations, 6-bit
     - Mean iterations, floating point
   * - 1.50
     - -1.51
     - 2,000
     - 8.80e-2
     - 7.10e-2
     - 17.3
     - 15.2
   * - 1.75
     - -1.26
     - 5,000
     - 3.38e-2
     - 2.32e-2
     - 13.5
     - 11.8
   * - 2.00
     - -1.01
     - 12,000
     - 1.60e-2
     - 8.42e-3
     - 10.9
     - 9.6
   * - 2.25
     - -0.76
     - 28,000
     - 5.61e-3
     - 3.68e-3
     - 8.9
     - 8.0

FER 1e-2 is reached at Eb/N0 2.11 dB by the 6-bit decoder and at 1.96 dB by
the floating-point one, a gap of 0.16 dB against the required 0.25 dB. The
default run in ``make test`` (test ``theory_ldpc_fer``) gave 2.11 dB,
1.96 dB and a gap of 0.15 dB in 84 s on one core.

The hardware stands behind the 6-bit curve because ``ldp_fer_target`` runs
the RTL on 800 frames at the operating point and compares every codeword
with ``bdg_ldpc_model`` (posteriors, iteration count and parity flag), and the
script compares its own decoder with the same model. Run as in ``make test``,
``ldp_fer_target`` found no mismatch in either simulator (18 s under the
simulator, 50 s under Verilator), with 8 frame errors in 800 under the
simulator and 11 under Verilator (the two draw different frames). Both are
consistent with FER 1e-2. The frame count is held to 800 because the
harness's watchdog ends a run at 3,000,000 clocks and a frame takes about
2,700 clocks at this point (about ten iterations of 256 clocks).

The LLR scale matters. With ``llr_scale`` = 16 (one step per nat) most
messages are one or two steps, and the normalization truncates a message of
one step to zero, so the 6-bit decoder almost never converges near 2 dB.
A reduced run (``--llr-scale 16 --errors 20 --max-frames 3000 --step 0.5``)
put its FER 1e-2 point at 3.14 dB against 2.05 dB for floating point, a gap
of 1.1 dB, and the script failed as it should. The requirement is met at
``llr_scale`` = 40 and missed at 16, so software should not leave the scale at
16 for these codes. No other scale has been measured.

Acquisition (dv/acq)
--------------------

The testbench plays the capture ring. It offers START descriptors with random
contents outside the acquisition settings and changes the preamble LFSR
registers just after each job is taken, to show that they were latched. The
ring model checks each read request (start 64 p, count 2 P + 64), serves the
window's samples with ``rd_last`` on the last one and zeros past the stored
end, and can pace the first pass at the writer's rate (one sample every 4.25
clocks) or run at full rate with random ``rd_valid`` gaps and ``req_ready``
backpressure. Results are taken with random backpressure, and
``evt.detected`` is checked in every clock.

The windows are synthetic: a raised-cosine preamble at a chosen start,
carrier offset and phase, random symbols after it, and white noise at a given
Es/N0 on the symbol instants, clipped to 12 bits.

The model (``bdg_acq_model``) computes the segment sums, the specified
radix-2^2 transform, the detector, the interpolation, the CORDIC phase and
every result field. The whole result descriptor is compared bit for bit. The
segment sums are not visible at the ports. They are checked through the
result instead, because every sum feeds the noise field and the peak cell. An
error that leaves all of them unchanged is not seen. The model's transform is
also compared with a floating-point DFT divided by N on every 16th hypothesis,
and must stay within m LSB. The peak amplitude must be within m + 1 of the
floating-point value. For detected preambles the model's own estimate must be
within one sample and half a bin of the truth.

The acquisition time is checked with no tolerance, because the specification
gives it as exact with no other terms. From the job handshake to the first
``res_valid`` the scoreboard counts the clocks in which the ring holds the unit
back (``req_valid`` high with ``req_ready`` low, or ``rd_ready`` high with
``rd_valid`` low), adds them to the formula for the job's clamped settings and
expects ``res_valid`` in exactly that clock. Every job of acq_time,
acq_n1024_p8192 and acq_skip and the job after each reset in acq_reset is
checked this way.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - acq_seg_l8, acq_seg_l16, acq_seg_l64
     - Segment lengths 8, 16 and 64, noiseless and noisy, with a short last
       segment and a window shorter than the last pass reads.
   * - acq_bin_edge
     - Offsets half a bin off a bin centre, at plus and minus the bin limit,
       and beyond it.
   * - acq_hyp_edges
     - The preamble at the first and at the last hypothesis.
   * - acq_n1024_p8192
     - N = 1,024 with P = 8,192 at L = 8. P = 256 with N = 64 is in acq_seg_l8.
   * - acq_noise_only
     - Windows with no preamble.
   * - acq_time
     - The time from job to result against the specified formula, exactly.
       The first pass at the writer's pace, full rate, read gaps, request
       backpressure with result backpressure, clamped settings (L = 70,
       ``win_sym`` 20 and 2,047), and noise-only windows over eight passes.
   * - acq_reset
     - A reset during set-up, the stream, the FFT and the final arithmetic,
       and while a detected result and a skipped job's result wait for
       ``res_ready``. No result and no ``evt.detected`` may come from the
       dropped job, and the outputs must be low while ``rst_n`` is low. Each
       reset is followed by a job in the first clock after it, which must be
       taken in that clock and give the exact result and time.
   * - acq_skip
     - Jobs with ``skip`` set and otherwise random contents, among normal
       jobs, back to back and under result backpressure. No read may be
       requested, the result must come in the clock after the job with
       ``acq`` all zero and everything else unchanged, and ``evt.detected``
       must stay low.
   * - acq_random
     - Random settings including clamped ones, ring gaps, result
       backpressure and short stored windows.
   * - acq_detect_smoke
     - The detection harness on four trials, judged on the model's result.
   * - acq_detect_target, acq_false_alarm_target
     - The requirement's acquisition target, 200 trials each, judged on the
       unit's own results (see below).

Acquisition target
------------------

The requirement asks for at least 95% detection with a 1,024-symbol preamble
at Es/N0 -10 dB and offsets uniform over the search range, an RMS frequency
error under a quarter bin, and at most 1% false alarms on noise-only windows,
over 200 trials each. acq_detect_target and acq_false_alarm_target measure it
with these settings.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - P, L, N
     - 1,024, 16, 128
     - Nseg = 64, so the FFT pads by two and a carrier between bins loses at
       most about 0.9 dB. This is the specification's own example profile,
       which is sustained at 50 Msym/s.
   * - W
     - 64 symbols
     - Two passes, 128 hypotheses, the timing window of the throughput case.
   * - B
     - 63
     - Every bin but -64, that is plus or minus 63 / 2,048 cycles per
       symbol. At the edge the segment sums lose 3.8 dB.
   * - alpha
     - 4,251
     - See below.
   * - Input level
     - 256 LSB per symbol, noise 572 LSB per rail
     - Es/N0 = A^2 / (2 sigma^2) = -10 dB on the symbol instants, which are
       the samples the correlator uses. Clipping at 2,047 is 3.6 sigma.

The threshold was set once, before any run, from the detector's definition.
alpha / 256 is the threshold on the ratio of the peak to the mean cell, and
on noise alone a cell is exponential, so a window of C cells passes it with
probability at most C exp(-alpha / 256). We set this to a design rate of
0.1% with C = 128 x 127 = 16,256, which gives alpha = round(256 ln(C / 0.001))
= 4,251 (a ratio of 16.6). The testbench computes it from the settings and
the same formula.

Each trial draws the preamble start uniformly over [0, 127] samples, the
carrier uniformly over [-63, 63] bins and the phase uniformly. A trial counts
as detected when ``detect`` is set and ``index`` + ``index_frac`` / 256 is
within one sample (one hypothesis step) of the true start. The frequency
error is ``freq`` against the true offset in bins, over the detected trials.
The noise-only windows have the same noise level, and every ``detect`` on one
is a false alarm. Every result is also compared bit for bit with the model.
The tests fail when a target is missed. The two simulators draw different
trials.

.. list-table::
   :header-rows: 1

   * - Figure (``make test``)
     - Target
     - Simulator
     - Verilator
   * - Detection, acq_detect_target
     - at least 95%
     - 200 of 200
     - 200 of 200
   * - RMS frequency error, acq_detect_target
     - under 0.25 bin
     - 0.114 bin
     - 0.112 bin
   * - False alarms, acq_false_alarm_target
     - at most 1%
     - 1 of 200
     - 1 of 200
   * - Run time of each test
     -
     - 25 to 40 s
     - 41 to 57 s, after a shared build of about 90 s
