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
     - The detection harness on four trials. The requirement's measurement
       runs with ``+test=detect_measure +trials=200 +esn0=-10``. It checks
       the detection, frequency-error and false-alarm targets only when
       there are at least 200 trials.

Not yet run
-----------

The 200-trial detection and false-alarm measurement and the frame-error-rate
comparison at 0.25 dB have harnesses but have not been run.
