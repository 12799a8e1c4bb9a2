Combiner back end
=================

The combiner's back end sits between the two front ends and the capture ring.
It pairs fe_a's and fe_b's output samples, correlates them over coherent
sub-blocks and longer blocks, and from each block measures the remaining
fringe-rate, phase and delay errors of antenna B. Blocks that carry signal
drive three loops whose corrections go back to the input side, where they are
added to the delay and fringe models. A lock test on the same blocks decides
whether combined windows may use the sum. For every window it chooses antenna
A, antenna B or the weighted sum, passes that stream to the capture ring with
a fixed latency, and reports the choice in a per-window record.

Conventions
-----------

Samples are the front ends' 12-bit I/Q (``bdg_sample_t``). For a pair we write
``A = ai + j aq`` for fe_a's sample and ``B = bi + j bq`` for fe_b's. ``floor``
rounds toward minus infinity, ``sat32(v)`` clamps ``v`` to the signed 32-bit
range, and ``x >> s`` on a signed value is ``floor(x / 2^s)``. A loop gain
(``bdg_gain_t``) has the value ``mant x 2^-shift``. ``ks`` and ``kb`` are
``cfg.ks_log2`` and ``cfg.kb_log2``, so a sub-block holds ``K_s = 2^ks``
pairs (``ks`` from 4 to 12) and a block ``K_b = 2^kb`` sub-blocks (``kb``
from 0 to 8). Angles are in cycles x 2^16 as signed 16-bit values, so they
run from -0.5 to just under 0.5 cycles.

Pairs and blocks
----------------

The two front ends run in lockstep, so their ``valid`` samples come in the
same clocks. A clock with ``win_a.valid`` is a pair. fe_b's window tags are
not used. A pair counts toward the correlators when ``win_a.in_win`` is set,
``cfg.enable`` is 1 and the input side reports B aligned (``loop.aligned``),
all in the pair's clock.

Counted pairs are numbered ``n`` within a block and cut into sub-blocks of
``K_s`` consecutive pairs, and ``K_b`` consecutive sub-blocks make a block.
The block in progress is discarded, with its sums, when any of these happen:

* a window ends (``win_a.eow``), so no block spans two windows and a partial
  block at window close is dropped,
* an in-window pair that does not count (combiner disabled or B unaligned),
* a model load (``ctl.model_load``),
* a pair that finds the pair queue full (see Throughput),
* the receive reset.

After a discard the next counted pair starts a new block with sub-block 0.
The previous pair ``A(n-1)``, ``B(n-1)`` of the first pair after a discard is
zero. Otherwise it is the counted pair before it, also across sub-block and
block boundaries.

Correlator sums
---------------

Over the ``K_s`` pairs of sub-block ``k`` the back end forms, exactly::

    R0(k)  = sum A(n)   conj(B(n))
    Rp(k)  = sum A(n-1) conj(B(n))        (B one sample late,  "R+1")
    Rm(k)  = sum A(n)   conj(B(n-1))      (B one sample early, "R-1")

and over the whole block the branch powers ``PA = sum |A(n)|^2`` and
``PB = sum |B(n)|^2``. The complex sums are then scaled to means per pair,
each rail separately::

    r0(k) = R0(k) >> ks,   rp(k) = Rp(k) >> ks,   rm(k) = Rm(k) >> ks

which are 25-bit signed values. All further sums are per block, restart at
every block, and use these scaled values.

.. list-table:: Block sums
   :header-rows: 1

   * - Sum
     - Definition
     - Use
   * - ``N``
     - ``sum over k of (r0i(k)^2 + r0q(k)^2)``, exact
     - Lock test (non-coherent)
   * - ``Mp``, ``Mm``
     - ``sum over k of |rp(k)|``, ``sum over k of |rm(k)|``
     - Delay detector (non-coherent)
   * - ``X(k)``
     - ``sum over i = 1 .. k of r0(i) conj(r0(i-1))``, exact, with
       ``X(0) = 0``
     - Frequency detector
   * - ``C``
     - ``sum over k of r0(k) exp(-j 2 pi phi(k))``
     - Phase detector (coherent)
   * - ``S``
     - ``sum over k of r0(k)``, exact
     - Status only

The sub-block phase trend is tracked through the block. After sub-block
``k`` the trend per sub-block is ``delta(k) = angle(X(k))`` (``delta(0) =
0``), and the accumulated trend is ``phi(0) = 0``, ``phi(k) = phi(k-1) +
delta(k)`` modulo one cycle. Derotating each sub-block by ``phi(k)`` lines
them up with sub-block 0 before the coherent sum, so a fringe-rate error of up
to a quarter cycle per sub-block costs little coherent gain. With ``kb = 0``
there is no cross product inside a block, the frequency detector reads zero,
and only the phase loop can follow the fringe rate.

Magnitudes, angles and rotations are computed with a 16-step CORDIC. Its
magnitude carries the CORDIC gain ``G = 1.64676``, which cancels in the delay
detector and does not matter for ``C``, whose angle alone is used. An angle
is within 2^-13 cycles of the exact ``atan2``, and a magnitude or rotation
within 2^-13 of the exact value times ``G`` plus 2 LSB. A model may therefore
use exact arithmetic throughout, with ``G`` left out.

Block results
-------------

When the last pair of a block has been summed, the back end derives::

    power_a = PA >> (ks + kb)          (unsigned, 24 bits)
    power_b = PB >> (ks + kb)
    nc      = N >> kb                  (mean |r0|^2, 48 bits)
    nref    = (power_a power_b) >> ks  (noise reference, 48 bits)
    p       = angle(C) + phi(K_b - 1)  (phase at the block's last sub-block)
    f       = delta(K_b - 1)           (trend, cycles per sub-block x 2^16)
    d       = floor(2^15 |Mp - Mm| / (Mp + Mm)) with the sign of Mp - Mm

``d`` is 0 when ``Mp + Mm`` is 0 and is clamped to -32,767 .. 32,767. The sum
``p`` wraps modulo one cycle like every angle.

``nref`` is the expected ``|r0|^2`` of a sub-block when the branches are
uncorrelated. Each product ``A conj(B)`` then has mean power ``power_a
power_b``, and the mean over ``K_s`` pairs has ``1 / K_s`` of it. With a
correlation coefficient ``rho`` between the branches the expected ``nc`` is
``nref (1 + rho^2 K_s)``.

Lock test
~~~~~~~~~

A block carries signal when::

    256 nc >= cfg.lock_mag nref

so ``cfg.lock_mag`` is the threshold in units of 1/256 of the noise
reference. It is good when it carries signal and also ``|p| <=
cfg.lock_phase`` (cycles x 2^16, ``|-32768|`` = 32,768).

The lock state counts good blocks. While unlocked, ``good_run`` good blocks
in a row lock the combiner when ``good_run`` reaches ``cfg.lock_count`` (a
count of 0 acts as 1), with a one-clock ``evt.lock``. While locked,
``bad_run`` blocks in a row that are not good unlock it when ``bad_run``
reaches ``cfg.unlock_count`` (0 acts as 1), with ``evt.unlock``. A good block
clears ``bad_run`` and any other block clears ``good_run``. Discarded or
dropped blocks count for nothing.

A model load clears the lock state and both runs, and so does ``cfg.enable``
= 0, which holds them cleared. Either raises ``evt.unlock`` if the combiner was
locked. The receive reset clears them without an event.

Loops
-----

Every block that carries signal updates all three loops, whether or not its
phase passes the lock test. The phase loop must pull in a phase error larger
than ``lock_phase``, which a phase-gated update would never allow. Blocks
without signal leave every correction where it is, so noise-only stretches of
B cannot walk the alignment away.

The errors to remove are::

    ep = -p          (cycles x 2^16, 17-bit signed)
    ef = -f          (cycles per sub-block x 2^16)

The sign follows from ``R0 = sum A conj(B)``: a B turned by a positive phase
relative to A gives a negative ``angle(R0)``, and theta must grow to turn it
back. ``d`` is positive when B arrives later than the current tau, so tau
grows.

The profile's ``freq_scale`` is the front end's output sample rate in samples
per clock, as a small floating-point number::

    freq_scale = e x 2^12 + m    (e = freq_scale[15:12], m = freq_scale[11:0])
    F          = m x 2^-(12 + e) fe output samples per clock

Software sets it from the input sample period ``T`` in clocks and ``decim`` as
``1 / (decim T)``, choosing the smallest ``e`` that keeps ``m`` below 4,096.
For example 200 Msps at ``decim`` = 2 gives ``F`` = 0.2353, ``e`` = 2, ``m``
= 3,855, and 20 ksps of fe output gives ``e`` = 14, ``m`` = 3,158.

The steps, with each product taken exactly and then scaled with an arithmetic
shift (a negative shift count is a left shift)::

    theta_step = sat32(floor(ep kp.mant 2^(16 - kp.shift)))
    freq_step  = sat32(floor(ep ki.mant m 2^(20 - e - ks - kb - ki.shift))
                       + floor(ef fk.mant m 2^(20 - e - ks - fk.shift)))
    tau_step   = sat32(floor(d decim dk.mant 2^(1 - dk.shift)))

with ``kp = cfg.phase_kp``, ``ki = cfg.phase_ki``, ``fk = cfg.freq_k``,
``dk = cfg.delay_k`` and ``decim`` from the profile. In loop terms,
``theta_step`` is ``kp`` times the phase error in cycles, ``freq_step`` adds
``ki`` times the phase error per block plus ``fk`` times the measured trend,
both converted to cycles per clock, and ``tau_step`` is ``dk`` times ``d /
2^15`` fe samples, converted to input samples. A gain with ``mant`` = 0 gives
a zero step and so freezes its loop. The two terms of ``freq_step`` make the
phase loop second order: the input side adds ``freq_corr`` to ``theta`` every
clock.

``decim`` and ``freq_scale`` are those of the profile of the window the
block lies in, as latched at its open. The gains are read when the block
finishes. Software changes ``ks_log2`` and ``kb_log2`` only while
``cfg.enable`` is 0, because the block being counted and the blocks still
being processed read them.

The steps go to the input side on the loop link in one clock with
``loop.update`` = 1, which adds them to ``tau_corr``, ``theta_corr`` and
``freq_corr``. That clock comes at most 200 clocks after the block's last
pair. Pairs that reach the back end in the meantime are summed into the next
block as usual.

Source and fallback
-------------------

The source of a window is decided in the clock of ``fe_ctl.open`` and held
until the window ends. The profile source is the one latched with the latest
``fe_ctl.start``, including a start in the same clock as the open.

.. list-table::
   :header-rows: 1

   * - ``cfg.enable`` at open
     - Profile source
     - Source used
     - Fallback
   * - 0
     - A
     - A
     - no
   * - 0
     - B or SUM
     - A
     - yes
   * - 1
     - A
     - A
     - no
   * - 1
     - B
     - B
     - no
   * - 1
     - SUM, with B aligned and the combiner locked at open
     - SUM
     - no
   * - 1
     - SUM, otherwise
     - A
     - yes

A fallback raises ``evt.fallback`` in the clock after the open. The source
value 3 is rejected by control before any window opens, and is handled as A
without fallback.

Output to the capture ring
--------------------------

Every field of ``win`` (``valid``, ``sample``, ``sow``, ``in_win``,
``burst_id``, ``eow``, ``cut``) is ``win_a``'s, delayed by exactly
``CMB_BE_LATENCY`` = 3 clocks, except the sample of an in-window pair, which
follows the window's source:

.. list-table::
   :header-rows: 1

   * - Source used
     - ``win.sample`` (each rail)
   * - A
     - fe_a's sample, unchanged
   * - B
     - fe_b's sample, unchanged
   * - SUM
     - ``sat12(floor((w_a a + w_b b + 2^14) / 2^15))``

Samples outside windows are fe_a's. ``w_a`` and ``w_b`` are ``cfg.w_a`` and
``cfg.w_b``, unsigned, with 1.0 = 32,768, read in the pair's clock, and
``sat12`` clamps to -2,048 .. 2,047. A window that opens in clock ``t`` uses
its source for the in-window samples from clock ``t + 1`` on, which are
exactly the samples fe_a tags with that window. So with the combiner disabled,
or with source A, the capture ring sees fe_a's link unchanged except for the
latency.

B's samples pass unchanged in a B window whatever the alignment. While B is
unaligned the input side feeds fe_b zeros, so such a window carries fe_b's
response to zero input. The record's ``aligned`` flag tells this case apart.

Window record
-------------

For every ``fe_ctl.open`` the back end pushes exactly one record on ``rec``,
in the clock after the window ends, which is the clock of the window's
``eow`` on ``win_a``. A window ends at ``fe_ctl.close`` or at a
``fe_ctl.open`` while it is open. Windows closed before their first sample
get a record too. A window still open at a receive reset gets none.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``burst_id``
     - ``fe_ctl.open_id`` of the open
   * - ``enabled``
     - ``cfg.enable`` in the clock of the open
   * - ``source``
     - Source used
   * - ``locked``
     - Lock state in the clock of the open
   * - ``aligned``
     - ``loop.aligned`` in the clock of the open
   * - ``fallback``
     - Fallback as in the table above
   * - ``align_err``, ``delay_err``
     - A pulse of ``loop.align_err`` or ``loop.delay_err`` in any clock from
       the one after the open to the one of the close
   * - ``tau``, ``theta``
     - ``loop.tau`` and ``loop.theta`` in the clock of the close

Status
------

.. list-table::
   :header-rows: 1

   * - Field of ``ctl.status``
     - Value
   * - ``aligned``
     - ``loop.aligned``
   * - ``locked``
     - Lock state
   * - ``tau``, ``theta``, ``freq_corr``
     - The input side's effective values from the loop link
   * - ``r0_i``, ``r0_q``
     - ``S >> kb`` of the last finished block, each rail sign-extended. This is
       the mean of ``A conj(B)`` per pair without derotation
   * - ``power_a``, ``power_b``
     - ``power_a`` and ``power_b`` of the last finished block
   * - ``blocks``
     - Blocks finished since the receive reset, modulo 2^32

The block fields change in the clock of the block's ``loop.update``, or in
the clock it would have come for a block without signal. Software can set the
weights from them: ``|r0|^2 / (power_a power_b)`` estimates ``rho^2``, and
with the two AGC levels equal the SNR ratio of the branches follows from
``rho`` and one branch's SNR.

``evt.align_err`` and ``evt.delay_err`` repeat the loop link's pulses in the
same clock.

Throughput
----------

The three correlators and the two powers share one pipeline of four 12-bit
multipliers, which takes one pair every 4 clocks. Pairs wait in a queue of
8, so bursts of faster pairs are absorbed and 0.25 pairs per clock can be
sustained, above the 0.235 of the highest symbol rate. A pair that finds the
queue full is not summed and the block in progress is discarded, so a profile
with a higher fe output rate loses blocks, never samples: the output to the
capture ring does not depend on the queue.

Block processing takes at most 200 clocks. A block that finishes while the
previous one is still being processed is dropped (no update, no lock count,
not in ``blocks``). At 0.25 pairs per clock that needs ``K_s K_b`` < 64,
outside the useful range.

Resets
------

The receive reset clears the pair queue, every sum, the lock state and runs,
the block count, the window state and any record not yet pushed, and holds
``win.valid``, ``win.eow`` and ``rec.valid`` low. The output link and the
record follow again from the first clock after it. The loop corrections
themselves live in the input side and are cleared there by the same reset.
The full reset reaches the back end through the receive reset, which is low
whenever the full reset is.
