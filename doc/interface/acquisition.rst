Acquisition
===========

Acquisition searches one captured window for the preamble over timing
hypotheses at half-symbol steps and over frequency bins. Sixty-four
correlation lanes form segment sums of the preamble for 64 consecutive
hypotheses while the preamble region streams past once. The sums are turned
from segment-major to lane-major order in a banked RAM, each lane's sums go
through one streaming FFT, and a single-pass detector keeps the largest cell,
its neighbours and the sum of all cells. At the end we run a CFAR test,
interpolate the peak in timing and frequency and return the job's descriptor
with the ``acq`` fields filled. In residual-carrier PM mode the same search
runs over chips (subcarrier half-cycles) instead of symbols, as the section
on PM mode describes.

Everything in this section is exact integer arithmetic. A model that follows
it reproduces every field of the result bit for bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``ring.job_valid``, ``job_ready``, ``job_desc``
     - in, out, in
     - One START descriptor per window. ``job_ready`` is high only while the
       unit is idle, so one job is taken at a time.
   * - ``ring.req_valid``, ``req_ready``, ``req_start``, ``req_count``
     - out, in, out
     - One read request per pass.
   * - ``ring.rd_valid``, ``rd_ready``, ``rd_sample``, ``rd_last``
     - in, out, in, in
     - Samples of the requested region, in order. ``rd_ready`` is high for the
       whole of a pass's stream and low otherwise.
   * - ``ring.res_valid``, ``res_ready``, ``res_desc``
     - out, in, out
     - The job's descriptor with the result filled in.
   * - ``cfg.cfg.pre_poly``, ``pre_seed``
     - in
     - Preamble LFSR, sampled when the job is accepted.
   * - ``evt.detected``
     - out
     - One-clock pulse in the clock in which a result with ``detect`` set is
       accepted.

Every valid is held with its payload stable until it is accepted. The unit
takes the rest of the ``rd_*`` stream of a request without stalling. It never
has more than one request outstanding and issues the next one only after the
last sample of the previous one.

Settings
--------

The settings come from ``job_desc.prof`` and are latched with the job.

.. list-table::
   :header-rows: 1

   * - Field
     - Symbol
     - Use and legal range
   * - ``acq.preamble_len``
     - P
     - Preamble symbols, 256 to 8,192.
   * - ``acq.seg_len``
     - L
     - Symbols per segment, 8 to 64. Values outside are clamped to this range.
   * - ``acq.fft_log2``
     - m
     - FFT size N = 2^m, m from 6 to log2(``MAX_FFT``). Values outside are
       clamped to this range.
   * - ``acq.win_sym``
     - W
     - Timing window in symbols, a multiple of 32 from 32 to 1,024. The unit
       runs ``win_sym / 32`` passes (bits 5 and up), clamped to 1 to 32.
       Below, W means 32 times the number of passes.
   * - ``acq.bin_limit``
     - B
     - Largest searched bin magnitude, 0 to 1,023.
   * - ``acq.cfar_alpha``
     - alpha
     - CFAR threshold in units of 1/256.
   * - ``acq.freq_scale``
     - F
     - Unsigned, cycles per symbol times 2^32 per bin, that is
       2^32 / (N L) rounded as software likes.
   * - ``carrier.mode``
     -
     - ``CARRIER_PSK`` or ``CARRIER_PM``. PM mode is described in its own
       section below.
   * - ``carrier.sc_cycles``
     - Nsc
     - Subcarrier cycles per symbol in PM mode, 1 to 16. Values outside are
       clamped to this range. Not used in PSK mode.
   * - ``sample_period``
     -
     - Clocks per sample, unsigned Q16.16.
   * - ``win_time``
     -
     - Time of the window's first sample.

The number of segments is Nseg = ceil(P / L). The control unit's profile check
guarantees Nseg <= N.

Passes and ring reads
---------------------

Hypothesis h, from 0 to 2W - 1, means that preamble symbol 0 is at window
sample h (samples are counted from the window's first sample, at 2 samples
per symbol). Pass p takes hypotheses 64 p to 64 p + 63, one per lane, lane
j = h - 64 p. For pass p the unit issues one request with ``req_start`` =
64 p and ``req_count`` = 2 P + 64, and takes that many samples. Passes run in
order p = 0, 1, and so on. The ring waits for the writer where samples are not
stored yet, so the first pass runs at the writer's pace and later passes at
up to one sample per clock.

Segment sums
------------

The preamble bits c(n), for n from 0 to P - 1, are the outputs of the
preamble LFSR (see Burst format) started from ``pre_seed`` for every pass.
Bit 0 means +1 and bit 1 means -1. Segment k of hypothesis h, for k from 0
to Nseg - 1, covers symbols n from k L to min((k + 1) L, P) - 1, so only the
last segment can be short. Its sum on each rail is::

    S_h[k].i = sum over n of (c(n) == 0 ? +x[h + 2n].i : -x[h + 2n].i)
    S_h[k].q = sum over n of (c(n) == 0 ? +x[h + 2n].q : -x[h + 2n].q)

where x[s] is window sample s as 12-bit signed I and Q. The sum is exact and
then clamped to 18 bits signed, [-131072, 131071]. Only +131,072 can occur
(64 samples of -2,048 negated) and it becomes +131,071.

In hardware lane j of pass p sees sample 64 p + t at stream position t and
adds it when t - j = 2 n is even with 0 <= n < P. Lane j closes segment k at
position t = j + 2 (k + 1) L - 2, so the lanes that close in one clock are 2L
apart and fall into different banks of the corner turn. The last segment of
every lane is written after the stream in a 16-clock drain.

Corner turn
-----------

The sums go to four single-port banks, bank j / 16, each 16 x ``MAX_FFT``
words of 36 bits (Q in bits 35 to 18, I in 17 to 0) at address
(j mod 16) x ``MAX_FFT`` + k. A bank takes at most one write per clock. The
FFT phase reads them back, one per clock, lane by lane.

FFT
---

Each hypothesis h gets an N-point FFT of the sequence a[k] = S_h[k] for
k < Nseg and a[k] = 0 for Nseg <= k < N. It is a decimation-in-frequency
radix-2^2 transform with a scale of 1/2 at every stage, so the result is
the DFT divided by N and no stage can overflow. The streaming pipeline
computes exactly the following in-place algorithm on complex values with
18-bit signed rails::

    for s in 0 .. m - 1:
        D = N >> (s + 1)
        for every block start base = 0, 2D, 4D, ... below N, and i in 0 .. D - 1:
            u = a[base + i]
            v = a[base + D + i]
            if s is odd and (base / 2D) is odd:
                v = (v.q, -v.i)                    # times -j, exact
            a[base + i]     = R(u + v)             # per rail
            a[base + D + i] = R(u - v)
        if s is odd and s <= m - 2:                 # twiddles after each pair
            M = 4 D
            for t in 0 .. N - 1:
                p = t mod M, q = p / D, n3 = p mod D
                e = n3 x (0, 2, 1, 3)[q]
                a[t] = T(a[t], e x 1024 / M)

    R(x) = sat18((x + 1) >> 1)
    T(a, k): (wr, wi) = twiddle(k)
             re = sat18((a.i x wr - a.q x wi + 8192) >> 14)
             im = sat18((a.i x wi + a.q x wr + 8192) >> 14)

The sums inside R and T are exact, ``>>`` is an arithmetic shift (floor) and
sat18 clamps to [-131072, 131071]. For odd m the last stage is a plain
radix-2 butterfly. The twiddle for k from 0 to 767 is the 16-bit pair
(wr, wi) = (cos, -sin) of 2 pi k / 1024, built from the table
c[r] = round(16384 cos(2 pi r / 1024)), r from 0 to 256 (round half away
from zero)::

    quadrant = k >> 8, r = k mod 256
    quadrant 0: cos =  c[r],        sin =  c[256 - r]
    quadrant 1: cos = -c[256 - r],  sin =  c[r]
    quadrant 2: cos = -c[r],        sin = -c[256 - r]

After the last stage a[t] holds bin b = bitrev_m(t), the m-bit reversal of
t, and the pipeline delivers the cells in that order. Bin b has the signed
bin number bs = b for b < N/2 and bs = b - N otherwise. A carrier of f cycles
per symbol puts the peak near bs = f N L.

The magnitude of a cell is M(h, b) = Y.i^2 + Y.q^2, 36 bits unsigned, exact.

Detector
--------

A cell (h, b) is searched when abs(bs) <= B. Over the searched cells the
detector finds the peak (h0, b0), the cell with the largest M. On a tie the
first in delivery order wins, which is the smallest h and then the smallest
bitrev_m(b). The cell count C is the number of searched cells,
2W x min(N, 2B + 1), and S is the sum of M over them (57 bits).

The peak has up to four neighbours: in timing (h0 - 1, b0) and (h0 + 1, b0),
and in frequency (h0, (b0 - 1) mod N) and (h0, (b0 + 1) mod N). Bins wrap as
the FFT does. A neighbour is present when it is a searched cell, so the
timing neighbours are missing at h = 0 and h = 2W - 1, and a frequency
neighbour is missing when it lies beyond the bin limit. A missing neighbour
has the value 0 in everything below. The neighbourhood sum is
E = M(peak) + the four neighbour values.

The burst is detected when::

    256 x C x M(peak) > alpha x (S - E)

with both sides exact (at most 73 bits). alpha / 256 is the threshold on the
ratio of the peak to the mean cell.

Interpolation
-------------

The fraction on each axis comes from a parabola through the neighbour on
each side (y-, y+) and the peak (y0), with missing neighbours at 0, in units
of 1/256::

    num = y+ - y-
    den = 2 (2 y0 - y- - y+)
    frac = sign(num) x floor(256 |num| / den),  0 if den = 0

Because y0 is the largest cell, frac lies in [-128, 128], and a missing
neighbour never pulls the fraction towards its own side. The timing fraction
frac_t uses the timing neighbours (y- at h0 - 1) and the frequency fraction
frac_f the frequency neighbours (y- at bin b0 - 1).

Results
-------

The result is ``job_desc`` unchanged except for ``acq`` and
``flags.no_detect``. Every field is filled whether or not the burst was
detected. With pos = 256 h0 + frac_t (at least 0, because frac_t >= 0 at
h0 = 0) and fbin = 256 bs0 + frac_f:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``acq.detect``
     - The CFAR test above.
   * - ``acq.index``
     - pos >> 8, the preamble start in samples from the window's first sample.
   * - ``acq.index_frac``
     - pos mod 256, in 1/256 sample.
   * - ``acq.freq``
     - (fbin x F) >> 8, arithmetic shift, low 32 bits. Cycles per symbol
       times 2^32.
   * - ``acq.phase``
     - The angle of the peak cell Y(h0, b0) in cycles times 2^16, from the
       CORDIC below. It is not corrected for timing or frequency.
   * - ``acq.amplitude``
     - min(65535, floor(sqrt(M(peak)))).
   * - ``acq.peak``
     - min(2^32 - 1, M(peak)).
   * - ``acq.noise``
     - min(2^32 - 1, floor((S - E) / C)).
   * - ``acq.peak_bin``
     - b0, the natural FFT bin index (0 to N - 1).
   * - ``acq.peak_hyp``
     - h0.
   * - ``acq.arrival_time``
     - ``win_time`` + ((pos x ``sample_period``) >> 24), modulo 2^64.
   * - ``flags.no_detect``
     - The inverse of ``detect``.

The phase is computed from (x, y) = (Y.i, Y.q) of the peak by a 16-step
vectoring CORDIC with 21-bit signed x and y and a 16-bit angle z::

    z = 0
    if x < 0: x = -x, y = -y, z = 32768
    for i in 0 .. 15:
        if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + A[i]
        else:      x, y, z = x - (y >> i), y + (x >> i), z - A[i]
    phase = z mod 65536

with A[i] = round(65536 atan(2^-i) / (2 pi)): 8192, 4836, 2555, 1297, 651,
326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0. The angle is within 24 units
(0.13 degree) of the exact angle whenever abs(Y.i) + abs(Y.q) is at least
2,624. Smaller inputs lose low bits in the shifts, so the bound widens to 55
units from 1,024, 176 units from 256 and 573 units from 64. These bounds were
found by running the recipe over every input with abs(Y.i) and abs(Y.q) up to
4,096 and a random sample of larger ones.

Residual-carrier PM mode
------------------------

In PM mode (``carrier.mode`` = ``CARRIER_PM``) the burst phase-modulates a
residual carrier with the symbols on a square-wave subcarrier of Nsc cycles
per symbol. A chip is one subcarrier half-cycle, so a symbol of value d
(+1 or -1) is 2 Nsc chips and chip c of it carries d (-1)^c on the data arm.
The front end delivers 2 samples per chip, and we run the PSK search
unchanged with chips in place of symbols. Only three things change: the
lanes correlate against the chip pattern, the detector tests pairs of
adjacent hypotheses, and the fine timing comes from an arctangent instead of
a parabola.

Chips
~~~~~

The preamble of P symbols is Pc chips, with::

    Pc = min(2 Nsc P, 8192)

The control unit's profile check refuses a PM profile with 2 Nsc P above
8,192 or with ceil(Pc / L) above the FFT size, so the clamp never acts on a
valid profile. The settings L and W and the bin spacing are in chips: a
segment is L chips, the window is W chips, hypothesis h still means that the
first preamble chip is at window sample h (half-chip steps), and F is cycles
per chip times 2^32 per bin, that is 2^32 / (N L).

Chip k of the preamble, for k from 0 to Pc - 1, has the sign::

    p(k) = c(floor(k / (2 Nsc))) XOR (k mod 2)

where c(n) is preamble bit n from the preamble LFSR as in PSK mode, so the
LFSR steps once every 2 Nsc chips. Bit 0 means +1 and bit 1 means -1. The
segment sums, the corner turn and the FFT are exactly as in PSK mode with P
replaced by Pc and c(n) by p(k): Nseg = ceil(Pc / L), and every pass issues
one request of 2 Pc + 64 samples at 64 p.

The chip pattern sums to zero over every pair of chips of one symbol, so the
residual carrier does not reach the detector. This holds exactly for every
segment when L is even, so profiles should use an even L. With an odd L a
small part of the carrier leaks into each segment sum.

Pair cells
~~~~~~~~~~

Through the subcarrier's fundamental, the correlation of the data arm against
the chip pattern goes as cos(pi t) for a timing error of t chips, so two
hypotheses half a chip apart are in quadrature. A single cell at a
quarter-chip error holds only half the energy (3 dB lost), but the sum of the
magnitudes of two adjacent cells is the same for any error. The detector
therefore works on pair cells::

    M2(h, b) = min(2^36 - 1, M(h, b) + M(h + 1, b))

for h from 0 to 2W - 2, where M is the cell magnitude of PSK mode. The clamp
only acts when all four rails of both cells are at -131,072.

The detector keeps the previous hypothesis's FFT output, magnitude and
value, in a one-frame buffer. The pair cell of h is formed while hypothesis
h + 1 streams past, also when h + 1 is the first lane of the next pass.
Hypothesis 0 forms no pair cell of its own.

Detector and CFAR test
~~~~~~~~~~~~~~~~~~~~~~

The rules of the Detector section hold with M2 in place of M and with 2W - 1
pair cells on the timing axis:

* A pair cell (h, b) is searched when abs(bs) <= B. The peak (h0, b0) is the
  searched pair cell with the largest M2. On a tie the first in delivery
  order wins, which is the smallest h and then the smallest bitrev_m(b).
* C = (2W - 1) x min(N, 2B + 1), and S is the sum of M2 over the searched
  pair cells.
* The neighbours of the peak are the pair cells (h0 - 1, b0), (h0 + 1, b0),
  (h0, (b0 - 1) mod N) and (h0, (b0 + 1) mod N). A timing neighbour is
  missing at h = 0 and h = 2W - 2, and a frequency neighbour beyond the bin
  limit. E is M2 of the peak plus its four neighbours, missing ones at 0.
* The burst is detected when 256 x C x M2(peak) > alpha x (S - E).

Note that the timing neighbours overlap the peak, since pair cell h0 - 1
holds M(h0, b0) too. This is intended: E then removes every cell that
carries the peak hypotheses from the noise sum. The frequency fraction
frac_f is the parabola of the Interpolation section on M2 values of the
frequency neighbours. The timing parabola is not used.

Choosing the window
~~~~~~~~~~~~~~~~~~~

The chip pattern still correlates at (1 - abs(r) / (2 Nsc)) of the peak r
chips off, so at large Nsc a burst fills the pair cells for about 2 Nsc chips
on either side of its peak. E removes only five of them, and the rest go
into the noise sum S. The ratio C x M2(peak) / (S - E) then has a ceiling,
reached without noise, that depends mainly on W / Nsc. Higher SNR only brings the
ratio closer to that ceiling, so a window that is too narrow can miss a
strong burst.

A PM profile should therefore use W of at least 8 Nsc chips, that is
32 chips for every four subcarrier cycles, rounded up to a multiple of 32.
For example Nsc = 16 needs W = 128 chips. The control unit treats a PM
profile with a narrower window as invalid (Registers, section "Profile
window"). With P = 256, B = 8, alpha = 4,096 (16 times the mean) and m = 0.8 rad,
the model gave the following for 200 bursts at Es_f/N0 = 6 dB, placed
anywhere in the window and within the bin limit, and for 20 noiseless
bursts, under Verilator and under the simulator (each draws its own bursts).
The ratios C x M2(peak) / (S - E) are given over alpha / 256, so a
detection needs more than 1.

.. list-table::
   :header-rows: 1

   * - Nsc
     - W (chips)
     - Detected
     - Lowest ratio at 6 dB
     - Lowest ratio without noise
   * - 16
     - 32 (2 Nsc)
     - 186, 188
     - 0.79, 0.80
     - 1.11, 0.83
   * - 16
     - 64 (4 Nsc)
     - 200, 200
     - 1.28, 1.27
     - 1.43, 1.40
   * - 16
     - 128 (8 Nsc)
     - 200, 200
     - 2.07, 1.97
     - 2.76, 3.23
   * - 4
     - 32 (8 Nsc)
     - 200, 200
     - 2.29, 2.19
     - 2.76, 2.92
   * - 1
     - 32 (32 Nsc)
     - 200, 200
     - 4.23, 4.19
     - 6.43, 6.58

At W = 2 Nsc a burst in the wrong part of the window stays below the
threshold even without noise. At W = 8 Nsc the lowest noiseless ratio is
2.76 or more at both Nsc = 4 and Nsc = 16, so strong bursts clear the
threshold by a factor of almost 3. No noise-only window raised a
detection at any W from 32 to 256 chips, as expected at this alpha. C counts
every searched bin while the leaked energy stays mostly in the peak's own
bins, so the ceiling should grow with B. Only B = 8 was measured, and a
profile with fewer bins or a larger alpha should be checked against the
model before use. The figures come from ``make test`` (``acq_pm_window_n1``,
``acq_pm_window_n4`` and ``acq_pm_window_n16``, which also run two bursts
and two noise-only windows of every setting on the unit).

Chip timing
~~~~~~~~~~~

Both cells of a pair have the same magnitude when the true timing lies half
way between them, and more generally the magnitudes of the two neighbours of
any cell are equal for every timing error (cos^2 and sin^2 of the same angle
on both sides). A parabola through magnitudes therefore always gives a
fraction of 0. We use the signed values instead. With Y(h, b) the FFT output
of PSK mode, the centre cell is the larger cell of the peak pair::

    hc = h0      if M(h0, b0) >= M(h0 + 1, b0)
    hc = h0 + 1  otherwise

    c0 = Y(hc, b0)
    cm = Y(hc - 1, b0)      (0 when hc = 0)
    cp = Y(hc + 1, b0)      (0 when hc = 2W - 1)

For a timing error of t chips, cm - cp = 2 A sin(pi t) and c0 = A cos(pi t),
so t = atan(Re((cm - cp) c0*) / (2 abs(c0)^2)) / pi. The cell at hc is late
by t chips when t > 0, so the first chip lies at sample hc - 2t. In exact
integer arithmetic::

    y = (cm.i - cp.i) x c0.i + (cm.q - cp.q) x c0.q
    x = 2 (c0.i^2 + c0.q^2)
    k = the smallest k >= 0 with  x >> k < 2^17  and  -2^17 <= y >> k < 2^17
    z = the CORDIC of the Results section on (x >> k, y >> k), bits 15 to 0
        read as a signed number
    r = (z + 32) >> 6,  or r = 0 when x = 0
    pos = min(2^19 - 1, max(0, 256 hc - r))

The shifts are arithmetic. Because x >= 0, the CORDIC takes no half-turn
and z is 65536 atan(y / x) / (2 pi) within the CORDIC's error, so r is
512 t, the timing error in 1/256 sample. The CORDIC is the one stated
under Results and a model reproduces r bit for bit with it. A model that
uses a floating-point arctangent instead gets r within one unit of
512 atan(y / x) / pi whenever (x >> k) + abs(y >> k) >= 1,747, which every k
above 0 meets, and within nine units from 64. No step divides.

Results in PM mode
~~~~~~~~~~~~~~~~~~

Results are in chip units and fill the fields of the Results section as
follows. Everything not listed is as in PSK mode.

.. list-table::
   :header-rows: 1

   * - Field
     - Value in PM mode
   * - ``acq.detect``
     - The CFAR test on pair cells.
   * - ``acq.index``, ``acq.index_frac``
     - pos >> 8 and pos mod 256, with pos from Chip timing. The window
       sample of the first preamble chip and its fraction in 1/256 sample.
   * - ``acq.freq``
     - (fbin x F) >> 8 as in PSK mode, with frac_f from the pair cells.
       Cycles per chip times 2^32.
   * - ``acq.phase``
     - The CORDIC angle of c0, the data arm's phase at hypothesis hc. It is
       not corrected for timing or frequency.
   * - ``acq.amplitude``
     - min(65535, floor(sqrt(M2(peak)))), the data arm's amplitude.
   * - ``acq.peak``
     - min(2^32 - 1, M2(peak)).
   * - ``acq.noise``
     - min(2^32 - 1, floor((S - E) / C)) over pair cells.
   * - ``acq.peak_bin``
     - b0.
   * - ``acq.peak_hyp``
     - h0, the first hypothesis of the peak pair, in half-chip steps.
   * - ``acq.arrival_time``
     - ``win_time`` + ((pos x ``sample_period``) >> 24), modulo 2^64.

Every field is bit-exact. The phase of c0 flips by 180 degrees when the
peak lies a whole chip off, because the chip pattern's correlation at an
offset of r chips goes as (-1)^r (1 - r / (2 Nsc)). For large Nsc the peak
can land one or two chips off at low SNR, and the carrier unit finds the
symbol boundary itself by searching the chip grouping over the preamble.

Acquisition time in PM mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The formula of the Acquisition time section holds with P replaced by Pc,
one more clock in set-up to form Pc and one more clock per pass for the pair
stage of the detector::

    T = 115 + sum over passes p of (T_wait,p + 2Pc + 64 + 65 N + 60)

The chip timing runs beside the divisions of the final arithmetic and adds
nothing to it. The first pass runs at the writer's pace. With fs the sample
rate, 4 Nsc times the symbol rate, the writer delivers a sample every
425 MHz / fs clocks, and the first pass takes about (2 Pc + 64) x 425 MHz / fs
clocks in place of 2 Pc + 64.

For example Nsc = 8, P = 512 (Pc = 8,192), L = 16, N = 512 and W = 256 chips
take 8 passes of 16,448 samples and 32,768 FFT points, 49,788 clocks each
with no ring wait. At 1 Msym/s the front end delivers 32 Msps, one sample
every 13.28 clocks, so the first pass waits about 202,000 clocks for its
samples (218,450 clocks in all) and the whole search takes about 600,400
clocks (1.41 ms). About 45,200 samples enter the ring in that time.

Supported PM combinations
~~~~~~~~~~~~~~~~~~~~~~~~~

Any profile that passes the control unit's check is supported. The table
gives the acquisition time of some, worked out from the formula above, with
no ring wait and with the first pass at the writer's pace, and the samples
that enter the ring during the search. These must fit in the ring beside the
window.

.. list-table::
   :header-rows: 1

   * - Nsc
     - P
     - Pc
     - L
     - N
     - W
     - T with no ring wait
     - Symbol rate
     - T with the first pass at the writer's pace
     - Samples written during T
   * - 1
     - 1,024
     - 2,048
     - 32
     - 64
     - 64
     - 16,875
     - 1 Msym/s
     - about 454,700 (1.07 ms)
     - about 4,300
   * - 2
     - 1,024
     - 4,096
     - 32
     - 128
     - 64
     - 33,387
     - 1 Msym/s
     - about 463,700 (1.09 ms)
     - about 8,700
   * - 4
     - 1,024
     - 8,192
     - 16
     - 512
     - 64
     - 99,691
     - 1 Msym/s
     - about 520,100 (1.22 ms)
     - about 19,600
   * - 4
     - 1,024
     - 8,192
     - 16
     - 512
     - 64
     - 99,691
     - 6.25 Msym/s (100 Msps)
     - about 153,100 (0.36 ms)
     - about 36,000
   * - 8
     - 512
     - 8,192
     - 16
     - 512
     - 256
     - 398,419
     - 1 Msym/s
     - about 600,400 (1.41 ms)
     - about 45,200
   * - 16
     - 256
     - 8,192
     - 32
     - 256
     - 256
     - 265,299
     - 1 Msym/s
     - about 358,100 (0.84 ms)
     - about 53,900
   * - 16
     - 256
     - 8,192
     - 32
     - 256
     - 256
     - 265,299
     - 1.5625 Msym/s (100 Msps)
     - about 318,800 (0.75 ms)
     - about 75,000

The chip rate is at most 50 Mchip/s (100 Msps), the top symbol rate of PSK
mode, so the front end and the ring see no higher rates than in PSK mode.

Skipped jobs
------------

The ring does not send jobs with ``skip`` set, but if one comes it is not
searched. The unit issues no read request and returns the descriptor in the
clock after the handshake (T = 1) with ``acq`` all zero, so ``detect`` is
clear. Everything else, ``flags`` included, is returned unchanged, and
``evt.detected`` stays low.

Acquisition time
----------------

A job taken in clock c (the clock of the ``job_valid`` and ``job_ready``
handshake) has ``res_valid`` high for the first time in clock c + T, with::

    T = 114 + sum over passes p of (T_wait,p + 2P + 64 + 65 N + 59)

This is exact, and there are no other terms. T_wait,p counts the clocks of
pass p in which the ring holds the unit back: clocks with ``req_valid`` high
and ``req_ready`` low, and clocks with ``rd_ready`` high and ``rd_valid`` low.
Backpressure on ``res_ready`` comes after T and does not change it.

The constant terms break down as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - Set-up (the segment count), up to the first ``req_valid``
     - 18, once
   * - Request clock
     - 1 per pass
   * - Stream
     - 2P + 64 per pass
   * - Drain of the last segments into the corner turn, with the FFT
       started in its last clock
     - 20 per pass
   * - FFT feed: 64 N points, N + 28 zeros to flush the pipeline and a
       closing clock
     - 65 N + 29 per pass
   * - FFT and detector pipelines emptying
     - 9 per pass
   * - The detector's last candidate
     - 3, once
   * - Final arithmetic (CFAR test, divisions, products, CORDIC, square root)
     - 93, once

For example P = 1,024, N = 128 and W = 64 (two passes) take
114 + 2 x (2,112 + 8,320 + 59) = 21,096 clocks when the ring never waits.

At 50 Msym/s the front end delivers 100 Msps, one sample every 4.25 clocks,
and a burst of Ns symbols with its guard lasts 8.5 Ns clocks. The first pass
runs at the writer's pace, so its wait overlaps the burst's own air time.
Back-to-back bursts are sustained when the rest of T (the later passes, the
FFTs and the final arithmetic) fits in the next burst's air time. Some
profiles:

.. list-table::
   :header-rows: 1

   * - P
     - N
     - W
     - T with no ring wait
     - Sustained at 50 Msym/s
   * - 1,024
     - 128
     - 64
     - 21,096 (about 28,000 with the first pass at the writer's pace)
     - yes, bursts of at least 2,500 symbols
   * - 2,048
     - 512
     - 128
     - 150,110
     - yes, bursts of at least 18,000 symbols
   * - 8,192
     - 1,024
     - 64
     - 166,248
     - only for bursts of over 19,500 symbols, so not for one 16,384-bit
       rate-4/5 codeword

A profile outside the envelope makes later bursts queue in the capture ring,
which reports overrun if it fills.

Reset
-----

``rst_n`` returns the unit to idle in the clock in which it is sampled low.
A job in progress is dropped at any point (set-up, stream, FFT, final
arithmetic, or a result waiting for ``res_ready``) and gives no result and no
``evt.detected``. While ``rst_n`` is low ``job_ready``, ``req_valid``,
``rd_ready`` and ``res_valid`` are low. The ring must treat its outstanding
request as cancelled and drop the rest of that stream.

The first job after reset can be taken in the first clock after ``rst_n``
rises, and it runs exactly as it would after any other job. RAM contents are
never relied on, so no clearing time is needed.
