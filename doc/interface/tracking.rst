Symbol timing and carrier tracking
==================================

Two units sit between the replay and the demapper. The timing unit (tim)
turns the replayed samples, two per symbol, into one on-time sample per
symbol. The carrier unit (pll) removes the carrier frequency and phase from
those symbols and resolves the phase ambiguity at every unique word. Both
loops run in the symbol domain with a fixed loop delay of ``LOOP_DELAY`` = 8
symbols, so a burst replayed at one sample per clock and one replayed slowly
give exactly the same symbols. A loop error of symbol j is applied at the
update of symbol j + 8, and a symbol whose error is not ready yet waits at
the input.

Fixed-point conventions
-----------------------

A loop gain (``bdg_gain_t``) has the value mant x 2^-shift, with ``mant``
unsigned. Gains multiply a detector output ``e`` (an integer) and the product
is taken with an arithmetic right shift, rounding toward minus infinity. All
widths below are in bits.

Symbols on both output links are ``bdg_symbol_t`` with 16-bit rails. A rail
value is 6 times the replayed 12-bit sample value at unit interpolation and
derotation gain, saturated to -32,768 to 32,767. The factor 6 keeps the 1/6 of
the cubic interpolator out of the datapath.

Timing unit
-----------

Input and output
~~~~~~~~~~~~~~~~

The replay's first data beat is window sample ``acq.index`` - 8, so the
first preamble symbol lies at input sample t0 = 8 + ``acq.index_frac`` / 256
(input samples counted from 0 in the burst). The unit emits one symbol per
on-time instant, the first being preamble symbol 0, until the replay's END.
Instants whose interpolator taps need samples after the last input sample
are not emitted. START is passed on unchanged. END is passed on after the
last symbol with ``res.tim_rate`` filled. A START with ``skip`` set is passed
on and followed by END with ``res.tim_rate`` = 0.

Interpolator
~~~~~~~~~~~~

A cubic Lagrange Farrow interpolator computes the value at t = n + mu from
the samples x[n-1], x[n], x[n+1], x[n+2] (mu in [0, 1), 16 bits)::

    6 c3 = -x[n-1] + 3 x[n] - 3 x[n+1] + x[n+2]
    6 c2 = 3 x[n-1] - 6 x[n] + 3 x[n+1]
    6 c1 = -2 x[n-1] - 3 x[n] + 6 x[n+1] - x[n+2]
    y    = 6 x[n] + ((6 c3 mu + 6 c2) mu + 6 c1) mu

each rail separately, with the result rounded and saturated to 16 bits. The
partial sums keep four fraction bits, so the result is within 1 LSB of this
formula evaluated in floating point with the same 16-bit mu. Samples before
input sample 0 are zero.

Timing NCO
~~~~~~~~~~

The instants come from a remainder ``r`` (unsigned, 4 integer and 32
fraction bits), kept relative to sample n - 2 when sample n is accepted.
Before sample 0, r = 10 + ``index_frac`` / 256. For each accepted sample n:

* If r < 1, symbol k has its on-time instant at t = n - 2 + r (mu = the top
  16 fraction bits of r), and r becomes r - 1 + P_k.
* Otherwise r becomes r - 1.

The midpoint between symbols k and k+1 lies at t_k + P_k / 2. With
s = r + P_k / 2 at the on-time instant of symbol k (accepted sample n), the
midpoint is evaluated when sample n + floor(s) is accepted, with mu = the top
16 fraction bits of s. For s < 1 that is sample n itself. Because r < 1 and
P_k < 8, floor(s) is at most 4. For example, P_k = 5.5 and r = 0.75 give
s = 3.5, so the midpoint is evaluated at sample n + 3 with mu = 0.5.
A midpoint is never due after the on-time instant of symbol k+1, and when
both fall on the same sample the midpoint is taken first. A sample never
carries two midpoints, because of the period's floor of one sample (below).
When the midpoint between k and k+1 falls on the sample of on-time instant
k+1, the r of that instant is at least P_k / 2, so its own s is at least 1.

Timing detector and loop
~~~~~~~~~~~~~~~~~~~~~~~~

With y_k the on-time output of symbol k and m_k the midpoint between symbols
k-1 and k (both complex, 16-bit rails), the detector output for k >= 1 is
the Gardner product (18-bit signed, positive when the instants are late)::

    e_k = (Re(m_k) (Re(y_k) - Re(y_k-1)) + Im(m_k) (Im(y_k) - Im(y_k-1))) >> 12

and e_0 = 0. Over the preamble (k < P, P = ``prof.acq.preamble_len``) the
detector is data-aided: e_k is forced to 0 when the known preamble symbols
a_k and a_k-1 are equal (no transition), because those products carry only
pattern noise. The preamble symbols come from the preamble LFSR (``cfg``
``pre_poly`` and ``pre_seed``) as in the burst format. Because an m-sequence
has a transition on half of its symbols, the mean detector gain is the same
in both phases.

The symbol period P_k (samples, 3 integer and 32 fraction bits) is set at
the on-time instant of symbol k from the integrator I (signed, units of
2^-32 samples)::

    u   = I_k-1 - ((e_k-8 x ki.mant) >> ki.shift)
    I_k = clamp(u, -2^26, 2^26)
    P_k = max(1, 2 + (u - ((e_k-8 x kp.mant) >> kp.shift)) x 2^-32)

with e_j = 0 for j < 1 and ``I_-1 = 0``. The floor of one sample keeps
r - 1 + P_k at or above 0, so a sample never carries two on-time instants,
nor two midpoints. Gains at the top of their range can need it, because with
``kp.mant`` 65,535 and shift 0 the proportional term alone moves P_k by up
to 2 samples. ``res.tim_rate`` is the last I_k, the symbol period minus 2
samples in units of 2^-32 samples (a symbol-rate error of +100 ppm gives
about -859,000).

For raised-cosine pulses with roll-off 0.35 the mean detector gain near lock
is about 0.6 A^2 / 2^12 per sample of timing error, where A is the symbol
amplitude on the 16-bit rails (measured in the unit test). With
kp x Kd = 0.02 and ki x Kd = 1e-4 per symbol the loop pulled in +-100 ppm and
+300 ppm within a 256-symbol preamble in the unit tests.

Flow control
~~~~~~~~~~~~

The unit accepts one sample per clock. It holds ``in_link.ready`` low when
the output buffer could not take the symbols in flight, when an on-time
instant is due and its period is not yet computed (P_k waits for e_k-8), and
between bursts until END has been sent.

A START can be accepted as soon as the previous END has been sent. Every
burst starts from the seeded NCO and loop state above, and no detector
output or loop state of the previous burst reaches it.

Residual-carrier mode
~~~~~~~~~~~~~~~~~~~~~

In a PM burst (``prof.carrier.mode`` = PM in the START) the unit times chips,
so it is the subcarrier loop. Everything above holds with chip in place of
symbol: the replay delivers two samples per chip, t0 is the first preamble
chip, one on-time sample leaves per chip, P_k is the chip period in samples,
the loop delay is 8 chips and ``res.tim_rate`` is the chip period minus 2
samples. The unit counts chips from the first preamble chip, and output j is
chip j of the burst. It does not group chips into symbols, which the carrier
unit does.

Only the data-aided part of the detector changes. The preamble is 2NP chips
(N = ``prof.carrier.sc_cycles``), and preamble chip k has the known value
a_k = a(floor(k / 2N)) (-1)^k, with a(m) the preamble symbols from the LFSR.
For k < 2NP the detector output e_k is forced to 0 when a_k equals a_k-1. A
chip boundary inside a symbol is always a transition, and a symbol boundary
(k = 2Nm) is one when preamble symbols m and m-1 are equal. For example with
N = 1 and preamble symbols +1, +1, -1 the chips are +1, -1, +1, -1, -1, +1,
so e_1 to e_3 are used, e_4 is forced to 0 and e_5 is used. From chip 2NP on
the detector is the plain Gardner product as in PSK.

Through the front end's fundamental filter the data arm is a sinusoid of one
cycle per two chips. For a timing error of tau samples the mean detector
output at a transition is then about A^2 sin(pi tau) / 2^12, which is a gain
of pi A^2 / 2^12 per sample, where A is the data arm's on-time chip amplitude
on the 16-bit rails. This is about five times the PSK figure, so the timing
gains of a PM profile are about a fifth of those for the same loop bandwidth
in chips. The residual carrier is the same from chip to chip and 90 degrees from
the data arm, so it adds nothing to the mean detector output.

Carrier unit
------------

Input and output
~~~~~~~~~~~~~~~~

The unit takes one symbol at most every two clocks. Every symbol of the burst
is passed on after derotation and ambiguity correction: the preamble, the
header, and per codeword the unique word and the payload. Symbols after the
burst's last payload symbol are dropped. START is passed on unchanged, and
END after the last symbol with ``res.locked``, ``res.slips``,
``res.pll_freq`` and ``flags.slip`` filled.

After it has passed the 128th header symbol (symbol P + 127) the unit takes
no symbol until the demapper's header result is accepted on ``bdg_hdr_if``.
The result gives the modulation of the payload, the codewords C and the
payload symbols S per codeword. With ``abort_burst`` set every symbol up to
END is dropped. If END arrives before the 128th header symbol, the unit does
not wait for a header result.

Symbol j of the burst is, with H = P + 128:

.. list-table::
   :header-rows: 1

   * - Symbols
     - Field
     - Detector
   * - 0 to P-1
     - preamble
     - data-aided, gains ``pre_k1..3``
   * - P to H-1
     - header
     - BPSK, decision-directed or Costas, gains ``trk_k1..3``
   * - H + c (64 + S) to H + c (64 + S) + 63
     - unique word of codeword c
     - held at 0, correlated
   * - H + c (64 + S) + 64 onward, S symbols
     - payload of codeword c
     - BPSK or QPSK, decision-directed or Costas, ``trk_k1..3``

Derotator
~~~~~~~~~

The NCO phase theta (48 bits, cycles x 2^48) is rounded to p = 10 bits, and
the symbol is multiplied by a table of c = round(2^14 cos(2 pi p / 1024)) and
s = round(2^14 sin(2 pi p / 1024))::

    z_i = (y_i c + y_q s + 2^13) >> 14
    z_q = (y_q c - y_i s + 2^13) >> 14

saturated to 16 bits. The table is generated from this formula.

Phase detector
~~~~~~~~~~~~~~

The detector output e (18-bit signed, saturated) is positive when the
symbols appear rotated counterclockwise. With sgn(x) = +1 for x >= 0, else
-1:

.. list-table::
   :header-rows: 1

   * - Mode
     - e
     - Gain per radian
   * - Data-aided (preamble, known a)
     - a z_q
     - A
   * - Decision-directed BPSK (``dd_mode`` = 1)
     - sgn(z_i) z_q
     - A
   * - Decision-directed QPSK (``dd_mode`` = 1)
     - sgn(z_i) z_q - sgn(z_q) z_i
     - 2 A / sqrt(2)
   * - Costas BPSK (``dd_mode`` = 0)
     - (z_i z_q) >> 14
     - A^2 / 2^14
   * - Costas QPSK (``dd_mode`` = 0)
     - -((((z_i z_q) >> 14) ((z_i^2 - z_q^2) >> 14)) >> 14)
     - A^4 / 2^42
   * - Unique word
     - 0
     - 0

A is the symbol amplitude on the 16-bit rails. The header is always BPSK.

Loop filter and NCO
~~~~~~~~~~~~~~~~~~~

The loop has three accumulators: phase theta (unsigned, 48 bits, cycles x
2^48), frequency F (signed, 48 bits, cycles per symbol x 2^48) and rate R
(signed, 48 bits, cycles per symbol^2 x 2^48), all wrapping. A gain term is
taken in units of 2^-48 cycles::

    g(e) = (e x mant x 2^16) >> shift

so ``mant`` x 2^-shift is the gain in cycles x 2^32 per unit of e. Symbol k
is derotated with theta_k. At the start of the burst::

    theta_0 = acq.phase x 2^32        (acq.phase is cycles x 2^16)
    F_0     = acq.freq x 2^16         (acq.freq is cycles per symbol x 2^32)
    R_0     = 0

and for every k >= 1, with e' = e_k-8 (0 for k < 8) and the gain set of
symbol k-8 (``pre`` when k-8 < P, else ``trk``)::

    theta_k = theta_k-1 + F_k-1 + g1(e') + rot_k x 2^46
    F_k     = F_k-1 + R_k-1 + g2(e')
    R_k     = R_k-1 + g3(e')

rot_k is the unique-word rotation below when symbol k-8 is the last symbol of
a unique word, else 0. ``res.pll_freq`` is F_k >> 16 at the last symbol. The
frequency resolution is 3.6e-15 cycles per symbol and the rate resolution
the same per symbol^2, so a Doppler rate of 1e-7 cycles per symbol^2 over
1e6 symbols (0.1 cycles per symbol of change) stays well inside the ranges.

For a loop noise bandwidth Bn (in units of the symbol rate) and detector gain
Kd per radian, the usual third-order design with gains G1, G2, G3 (radians
per radian) is programmed as mant x 2^-shift = G x 2^32 / (2 pi Kd). For
example, with wn = Bn / 0.7845 we use G1 = 2.4 wn, G2 = 1.1 wn^2 and
G3 = wn^3. Over a short preamble at low Es/N0 the rate accumulator only
picks up noise (at 0 dB a 1,024-symbol preamble at Bn = 0.01 left a rate
error of about 1e-6 cycles per symbol^2, which the tracking loop at
Bn = 0.001 could not absorb), so ``pre_k3`` is normally 0.

Unique words and phase ambiguity
--------------------------------

Over each unique word the loop's detector input is 0, so the NCO runs on its
frequency and rate, and the unit forms the correlation and the level::

    C = sum over the 64 symbols of u_k z_k      (u_k = +-1, unique-word bit k)
    E = sum over the 64 symbols of |z_i| + |z_q|

The rotation q (multiples of 90 degrees) is, for a QPSK burst, 0 when
abs(C_i) >= abs(C_q) and C_i >= 0, 2 when abs(C_i) >= abs(C_q) and C_i < 0, 1
when abs(C_q) > abs(C_i) and C_q > 0, and 3 otherwise. For a BPSK burst it is
0 when C_i >= 0, else 2. The rotation is added to the NCO (rot of 90 degrees
x q, applied at the update of the symbol 8 after the unique word's last), and
every later symbol is multiplied by j^-q. The symbols derotated before the
NCO took the correction get the same quarter-turn at the output, so every
symbol after the unique word leaves corrected. The unique word's own symbols
leave uncorrected. A nonzero q counts one slip (``res.slips`` saturates at
255) and sets ``flags.slip``.

Lock detector
-------------

The lock test uses the same C and E, over the last 64 preamble symbols (with
the preamble symbols as u and q = 0) and over every unique word (after its
rotation). With proj the real part of C x j^-q, the unit is locked when::

    256 x proj >= lock_threshold x E

``res.locked`` is the result of the last test in the burst. A negative proj
never passes. With no noise and no phase error proj = E, so
``lock_threshold`` is the required fraction of 256.

Noise lowers the ratio 256 x proj / E even when the loop tracks perfectly,
because E grows with the noise and proj does not. Software should therefore
pick ``lock_threshold`` from the lowest Es/N0 it expects, well below the mean
of that ratio. The table gives the mean and standard deviation of the ratio
over one 64-symbol window for BPSK symbols of amplitude A on the in-phase
rail, ideal phase and Gaussian noise (Es = A^2, N0 twice the noise variance
per rail). It was computed from these statistics, not measured on the unit.
A residual phase error phi scales the mean by about cos(phi).

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Mean ratio
     - Standard deviation
     - Suggested ``lock_threshold``
   * - -3 dB
     - 130
     - 12
     - 64
   * - 0 dB
     - 158
     - 9
     - 112
   * - 3 dB
     - 182
     - 6
     - 150
   * - 6 dB
     - 200
     - 5
     - 176
   * - 10 dB
     - 217
     - 3
     - 200

The suggested value is the mean less five standard deviations, rounded
down. For example, a receiver that must report lock down to 0 dB uses 112.
Note that a value of 128 fails about two tests in five at -3 dB with perfect
tracking, so "half" is not a safe choice at low Es/N0. An unlocked loop gives
a ratio near 0 on average.

Residual-carrier PM mode
------------------------

A burst whose START has ``prof.carrier.mode`` = PM arrives at the carrier
unit as chips, one beat per subcarrier half-cycle, with beat 0 on the first
preamble chip. N is ``prof.carrier.sc_cycles`` and a symbol is 2N chips. The
unit derotates every chip with its own NCO phase and adds the chips of each
symbol twice, once for the carrier arm and once for the data arm. The loop
tracks the residual carrier on the carrier arm, and the data arm, turned back
by 90 degrees, leaves as the symbol. Everything else in this chapter holds
in symbols: the burst layout, the wait for the header result after symbol
P + 127, the unique words and the payload of each codeword, the dropping of
symbols after the last payload symbol and the END fields. The header result
from the demapper is the same as in PSK. The sections below give what
differs.

The unit takes one chip at most every two clocks, and it sustains that rate
at every N, apart from the short waits for the carrier check and the
grouping searches below.

Arms and output symbol
~~~~~~~~~~~~~~~~~~~~~~

For a symbol of L chips (L = 2N except for the regrouped symbols below), with
derotated chips y_0 to y_L-1 counted from the symbol's first chip::

    C = y_0 + y_1 + ... + y_L-1                    carrier arm
    D = y_0 - y_1 + ... + (-1)^(L-1) y_L-1         data arm

The sums are exact. Both arms are scaled to the 16-bit rails by the shift s,
with an arithmetic right shift and saturation on each rail::

    a = sat16(C >> s)        b = sat16(D >> s)

.. list-table::
   :header-rows: 1

   * - N
     - 1
     - 2
     - 3 and 4
     - 5 to 8
     - 9 to 16
   * - s
     - 1
     - 2
     - 3
     - 4
     - 5

When the symbol's half-turn flag (below) is set, a is negated, with -32,768
becoming 32,767. The data arm b is negated in the same way when exactly one
of the half-turn flag and the data sign (below) is set. The output symbol is
b turned by -90 degrees::

    out.i = b_q        out.q = -b_i

again with -32,768 becoming 32,767. With the loop locked, C lies on the
positive real axis and D on the imaginary axis, so the output symbol carries
the bit on ``out.i`` as a BPSK symbol does in PSK. Its amplitude is 2N / 2^s
(0.56 to 1) times the data arm's amplitude per chip, so at N = 8 a data arm
of 2,000 per chip leaves as 2,000 and at N = 3 as 1,500. One symbol leaves
per symbol, in the same ``bdg_symbol_t`` stream as in PSK.

Residual-carrier detector
~~~~~~~~~~~~~~~~~~~~~~~~~

The detector works on the carrier arm a, in phase and not squared, so its
output is Im(a), the sine of the carrier phase error times abs(a):

.. list-table::
   :header-rows: 1

   * - Symbols
     - e
     - Gain per radian
   * - preamble symbols 0 to 63
     - sgn(a_i) a_q
     - abs(a) (1 - 2 Q(abs(a) / sigma))
   * - from preamble symbol 64 on
     - a_q
     - abs(a)

Here sgn is that of the PSK phase detector, so a_i = 0 counts as positive,
sigma is the noise deviation per rail of a, and Q is the Gaussian tail
function. With a carrier amplitude A_c per chip, abs(a) is about
2N A_c / 2^s, and the loop gains are programmed with Kd = abs(a).

The NCO can start half a turn off. Two things put it there. An odd grouping
offset puts acquisition's phase on the wrong side, and a seed more than a
quarter turn out (acquisition's phase is not corrected for the frequency
fraction) is nearer the far point. Over the first 64 symbols the sign of a_i
is taken out, so the loop pulls toward the nearer of the two points and never
waits on the unstable null of a_q. The carrier check below then puts the
NCO on the carrier, and from symbol 64 on the plain a_q has a single stable
point. Note that sgn(a_i) a_q loses slope at a low carrier-arm SNR, because
sgn(a_i) is then often wrong. At the implementation-loss point (Es/N0 3 dB,
m = 1.2 rad, N = 8) the carrier arm is at -5.8 dB per symbol and keeps only
0.53 of its slope, while a_q keeps all of it at any SNR. The carrier arm does
not depend on the data, so the detector runs over the unique words as well.
``dd_mode`` and the header's ``qpsk`` are not used.

Carrier check
~~~~~~~~~~~~~

The residual carrier has no phase ambiguity, so the unit takes the NCO's
half turn from the carrier arm itself, early in the preamble. It sums the
carrier arm over preamble symbols 0 to 63 exactly::

    K = sum of a over preamble symbols 0 to 63

When Re(K) is negative, symbol 64 carries rot = 2 (a half turn) to the loop,
which reaches the NCO at the first chip of symbol 72, and the half-turn flag
is set on symbols 64 to 71, which were derotated before the NCO took the
turn. When Re(K) is zero or positive, rot is 0 and no flag is set. This is
the only turn of the NCO in a PM burst. The unit takes no chip of symbol 64
until the check has decided, which is about ten clocks after the last chip
of symbol 63 is taken.

Re(K) has 64 times the carrier arm's SNR per symbol (12.3 dB at the
implementation-loss point), so it is decided wrongly only when the phase
error over symbols 0 to 63 is near a quarter turn. Either choice then
leaves the loop a quarter turn or so from its stable point and far from the
unstable one, which only lengthens the pull-in.

For example, at the implementation-loss point with P = 512, Bn = 0.005 over
the preamble (G1 = 0.0153 and G2 = 4.46e-5 per symbol, ``pre_k3`` = 0) and
acquisition's frequency error of 0.3 bin (3.5 mrad per symbol), the loop
runs at full slope from symbol 64 on. Without noise and with acquisition's
phase right, the phase error is
0.146 rad at symbol 256 and 0.059 rad at symbol 511, the estimate window
P - floor(P/2) to P - 1 of the demapper. Over every seed phase the error in
that window stays within 0.34 rad and moves by at most 0.17 rad across it,
so the window's complex amplitude loses at most 0.013 dB to the phase error
(0.30 dB for a projection on the in-phase rail). With the noise of the point
and a random seed phase, the complex amplitude lost 0.055 dB on average and
0.23 dB at most over 300 bursts, against 0.16 and 2.5 dB with sgn(a_i) a_q
over the whole preamble. These figures come from a symbol-rate model of the
loop with its delay of 8 symbols (``make test``, theory_pm_preamble_loop).

We considered a data-aided detector over both arms, because the data arm
holds sin^2(m) of the power. It was not chosen, because its gain is
abs(a) + abs(b) and not abs(a) (3.3 times at the point), so the loop's
bandwidth would change in mid-preamble, and because the data arm's sign
depends on the grouping until the preamble is searched.

Loop filter and NCO
~~~~~~~~~~~~~~~~~~~

The NCO steps once per chip, and the loop filter is updated once per symbol,
at the first chip of the next symbol. The accumulators are those of PSK, but
F is in cycles per chip x 2^48 and R in cycles per chip per symbol x 2^48.
At the start of the burst::

    theta_0 = (acq.phase - 16384 mod 2^16) x 2^32
    F_0     = acq.freq x 2^16         (acq.freq is cycles per chip x 2^32)
    R_0     = 0

The 16,384 is the quarter turn from the data arm's phase, which acquisition
measures, back to the carrier. For every chip n >= 1, when chip n is the
first chip of symbol k (k >= 1)::

    theta_n = theta_n-1 + F + g1(e') + rot x 2^46
    F       = F + R + g2(e')
    R       = R + g3(e')

with e' = e_k-8 (0 for k < 8), the gain set of symbol k-8 and rot the
rotation carried by symbol k-8 (only symbol 64 carries one, from the carrier
check). For any other chip, theta_n = theta_n-1 + F. Chip n is derotated
with theta_n. The loop delay is thus 8 symbols, as in PSK, and a chip that
needs an error not yet computed waits at the input. ``res.pll_freq`` is
F >> 16 after the last chip, in cycles per chip x 2^32 like ``acq.freq``.

Because F advances the phase 2N times per symbol, the gains are programmed
with that factor taken out of G2 and G3::

    k1 = G1 x 2^32 / (2 pi Kd)
    k2 = G2 x 2^32 / (2 pi Kd 2N)
    k3 = G3 x 2^32 / (2 pi Kd 2N)

For example, at N = 8 the values of k2 and k3 are 1/16 of those that PSK
would use for the same G and Kd. The preamble and tracking gain sets apply as
in PSK.

Chip grouping
~~~~~~~~~~~~~

The unit's grouping starts with symbol k on chips 2Nk to 2Nk + 2N - 1.
Acquisition can place the burst a chip or two off, because the chip
pattern's correlation at an offset of r chips is (-1)^r (1 - abs(r) / 2N),
which at N = 16 is 0.97 one chip off. At the acquisition point it picks such
a cell in a few percent of bursts. The data arm then changes sign for an odd
r and loses abs(r) / 2N of its amplitude. A timing slip of one chip in the
payload has a worse effect. At N = 1 it gives D = -(d(k) + d(k+1)), which is
0 for half the symbols, and a unique-word correlation would only flip the
sign and leave the boundary wrong for the rest of the burst. The unit
therefore searches the grouping, twice over the preamble and again at every
unique word.

For a symbol k of the current grouping whose first chip is b, the data arm
at offset r is::

    D_r(k) = x_b+r - x_b+r+1 + ... - x_b+r+2N-1
    d_r(k) = sat16(D_r(k) >> s)

where x_n is the derotated chip y_n, except that over the preamble searches
a chip derotated after the NCO took the carrier check's half turn (from the
first chip of symbol 72 on) is negated. The preamble searches thus see every
chip as derotated without that turn, and their sums stay coherent across it.
The unique-word searches use x_n = y_n. A search turns d_r(k) by -90
degrees, as the output symbol is turned, and correlates it with the known
bits u_k (+1 for bit 0, -1 for bit 1) over its symbols::

    M_r = sum of u_k t_r(k)        t_r(k) = Im(d_r(k)) - j Re(d_r(k))

M_r is kept exactly (30 bits per rail). Each offset gets a score Q_r, which
the preamble search and the unique-word search form differently:

.. list-table::
   :header-rows: 1

   * - Search
     - Q_r
   * - preamble
     - abs(Re(M_r)) + abs(Im(M_r))
   * - each unique word
     - Re(M_r), signed

The chosen offset is the one with the largest Q_r, a tie going to the
earlier in the order 0, -1, +1, -2, +2. The preamble searches do not use the
sign, so that a wrong carrier check or a loop still pulling in cannot steer
them. With P2 = floor(P / 2):

.. list-table::
   :header-rows: 1

   * - Search
     - Symbols correlated
     - Offsets
     - Regrouped symbol
   * - first half of the preamble
     - preamble symbols 1 to P2 - 3, preamble bits
     - -2 to +2 (N >= 2), -1 to +1 (N = 1)
     - preamble symbol P2 - 1
   * - whole preamble
     - preamble symbols 1 to P2 - 3 and P2 + 1 to P - 3, preamble bits
     - as the first half, and within its reach of acquisition's grouping
     - preamble symbol P - 1
   * - each unique word
     - unique-word symbols 0 to 61, unique-word bits
     - -1 to +1
     - unique-word symbol 63

At N = 1 an offset of two chips is a whole symbol, so the preamble searches
stop at one chip. The regrouped symbol is 2N + r chips long, so every later
symbol starts r chips later than before. For r > 0 the r chips are added to
the regrouped symbol, which in effect drops them, and for r < 0 the regrouped
symbol is abs(r) chips short, which in effect inserts abs(r) chips ahead of
the next symbol. Its arms are formed over its L chips with the rules above.
For example, at N = 16 with the burst one chip later than acquisition placed
it, the first preamble search picks +1, preamble symbol P2 - 1 is 33 chips
long, and the header starts on chip 32P + 1. The unit takes no chip of a
regrouped symbol until its search has decided. The search decides about 20
clocks after the last chip it needs is taken, so the wait is at most that
long and only at small N, and the result does not depend on the replay rate.

The preamble is searched twice so that its second half, over which the
demapper estimates the preamble SNR, already leaves on the right grouping,
while the grouping of the header and payload still rests on the whole
preamble. The first search regroups symbol P2 - 1 by its choice r1. The
second search forms M_r on the new grouping over symbols P2 + 1 to P - 3 and
adds the first search's correlation at the same chip position, which was at
offset r + r1 of acquisition's grouping::

    W_r = M_r (symbols P2 + 1 to P - 3) + M_r+r1 (symbols 1 to P2 - 3)

It takes only the offsets r whose total r + r1 also lies within the first
search's offsets, scores them by Q_r = abs(Re(W_r)) + abs(Im(W_r)), and
chooses as above. In the example above the second search weighs r = -2 to +1
(totals -1 to +2) and keeps r = 0. Had noise made the first search pick 0,
the second would see the whole preamble peak at r = +1 and regroup symbol
P - 1 by one chip. Neither preamble search is a slip.

Data sign
~~~~~~~~~

Every search also sets the data sign, which negates the data arm of the
regrouped symbol and of every later symbol until the next search. A
preamble search sets it when the real part of the chosen offset's
correlation (M_r1 for the first search, W_r for the second) and Re(K) of the
carrier check have opposite signs, a zero counting as positive. Because the
searches see the chips without the check's half turn, this product is the
sign of the data arm as the NCO now derotates it. A unique-word search
clears the data sign. The data sign is clear from the start of the burst to
symbol P2 - 2.

The sign covers both causes of an inverted data arm. For example, with the
burst one chip later than acquisition placed it and no noise, acquisition's
phase is half a turn off, so Re(K) is negative and the check turns the NCO.
The first search picks +1. It sees the chips without the turn, so Re(M_+1)
is negative as well, the data sign stays clear, and the regrouped symbol
leaves with the bit on ``out.i``. A wrong odd pick at the
end of the preamble, by noise, leaves the grouping one chip off. The data
arm is then inverted and 1/2N weaker, and Re(W_r) of the pick comes out
negative, so the data sign sets (when Re(K) is positive) and the header
leaves with the right sign. The carrier loop is not touched. At the first
unique word the signed search sees Re(M_r) near +62 times the symbol
amplitude at the true offset, one chip from the current grouping, regroups
there, counts a slip and clears the data sign, so codeword 0 leaves on the
right grouping with the right sign.

From the header on the NCO has no ambiguity, so the unit makes no
quarter-turn or half-turn correction at a unique word in PM, and the
unique-word search uses the sign. With the right grouping Re(M_0) is about
+62 times the symbol amplitude. An odd offset negates the data arm, and
Re(M_r) at r = -1 and +1 is about -(1 - 1/2N) times that. An offset of -1 or
+1 is therefore chosen only when the chips have moved, where by magnitude
alone the two would score within 1/2N of offset 0. A unique-word search with
a nonzero offset counts one slip (``res.slips`` saturates at 255) and sets
``flags.slip``. It needs no carrier correction, because the carrier arm does
not depend on the grouping.

Search performance
~~~~~~~~~~~~~~~~~~

The preamble searches tell neighbouring offsets apart only by the two
boundary chips of each symbol, so their rate of wrong picks grows with N and
falls with P and Es/N0. It depends almost only on x = P (Es_f/N0) / N. The
table gives the share of bursts that end the preamble on a wrong grouping at
x = 12 and x = 20, at the right timing and with the carrier derotated
cleanly, from the Gaussian law of the two searches (``make test``,
theory_pm_preamble_loop, 100,000 trials each, and theory_pm_search for the
rates at the measured points).

.. list-table::
   :header-rows: 1

   * - N, P
     - Wrong at x = 12
     - Wrong at x = 20
   * - 1, 256
     - 0.027
     - 0.0047
   * - 2, 1,024
     - 0.038
     - 0.0072
   * - 4, 1,024
     - 0.043
     - 0.0086
   * - 8, 512
     - 0.043
     - 0.0090
   * - 16, 256
     - 0.048
     - 0.0101

The carrier unit's rates agree with the law where they were measured
(``make test``, pll_pm_search_*). At N = 4, P = 1,024 and Es_f/N0 = -10 dB
(x = 25.6) the law gives 0.0031 and the unit picked wrongly in 2 of 600
bursts under Verilator. At N = 8, P = 512 with the data arm at -10 dB per
symbol (x = 5.2) the law gives 0.183 and the unit 108 of 600, and at N = 16,
P = 256 (x = 1.3) 0.480 against 316 of 600. The simulator draws other
trials, and its counts move with the testbench's random streams. With the
carrier-unit testbenches seen so far it gave 0 of 600, 100 to 106 and 264
to 287.

The PM acquisition figure (detection at least 95%, a wrong grouping after
the search counting as a miss) therefore holds where x >= 12, provided that
acquisition itself detects every burst, because at x = 12 the search alone
takes the whole 5%. With x >= 20 the search's share is about 1% or less,
which leaves room for acquisition's own misses. For example, N = 16
needs P Es_f/N0 >= 192, which with the longest preamble at N = 16
(P = 256) is Es_f/N0 >= -1.3 dB, and N = 4 with P = 1,024 meets it down to
Es_f/N0 = -13.3 dB. Outside this region a wrong grouping is left to the
unique-word search, which corrects only one chip, and to the data sign.

Lock detector
~~~~~~~~~~~~~

The lock test uses the carrier arm a (after the half-turn flag) with u = +1
over windows of 64 symbols that were all formed on one grouping: the first
64 header symbols (symbols P to P + 63), and the first 64 payload symbols of
every codeword, which follow the regrouping at its unique word::

    C_w = sum of a        E = sum of |a_i| + |a_q|
    proj = Re(C_w)

The unit is locked when 256 x proj >= ``lock_threshold`` x E, and
``res.locked`` is the result of the last test. A burst that ends before
symbol P + 63 has no test and reads unlocked. The level table for PSK
applies with Es replaced by the carrier arm's energy per symbol.

The windows avoid the unique words, because a unique word whose chips
slipped by one is formed on the old grouping until its last symbol. The
data arm then leaks onto the carrier arm, in quadrature and worth 0 or
2 sin(m) per symbol against 2N cos(m), which at N = 1 and m = 0.9 lowers the
ratio to about 0.61 of its value and fails a lock test that the loop
deserves. The payload after the unique word is on the corrected grouping.

END of a PM burst
~~~~~~~~~~~~~~~~~

END carries ``res.locked`` (the last lock test on the carrier arm),
``res.slips`` (the unique-word regroupings), ``res.pll_freq`` (cycles per
chip) and ``flags.slip``. Chips after the last payload symbol are dropped,
and so are the chips of a symbol that END cuts short.

Loop harness
------------

The loop harness in the testbench drives both units in series from a burst
generator (noise, carrier frequency, phase and Doppler rate, symbol-rate
error), answers the header result, and compares the carrier NCO phase with
the generator's carrier at every symbol. It reports the RMS phase error
against the linearized prediction sqrt(Bn / (Es/N0) (1 + 1 / (2 Es/N0))) for
a Costas BPSK loop, and the cycle slips. The burst length, Es/N0, Bn,
symbol-rate error, Doppler rate and timing gains are plusargs.

Resets
------

``rst_n`` returns both units to idle between bursts, with the loops
cleared. While it is low neither unit accepts a beat or a descriptor, and
neither presents one. The cycle after it rises a START is accepted.
