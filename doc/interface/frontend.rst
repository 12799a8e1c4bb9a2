Front end
=========

The front end (``bdg_fe``) takes the DDC's complex samples, removes the
predicted Doppler with an NCO, decimates with a five-stage CIC, applies the
compensation and matched filter, optionally halves the rate with a fixed
halfband, and levels the result with an AGC. Its output is 12-bit I/Q at two
samples per symbol, tagged with the window markers that the capture ring
needs. Every filter and the NCO advance only on accepted input samples, so
gaps in the input valid change nothing but timing.

.. code-block:: text

   s_axis_iq -> mixer -> CIC (R) -> normalize -> FIR (33) -> halfband (/2) -> AGC -> tags -> win
                  ^                                            bypassable
                 NCO

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``s_axis_iq_tvalid``
     - in
     - Input sample valid, at most one sample per clock
   * - ``s_axis_iq_tready``
     - out
     - 1 whenever ``rst_n`` is high, 0 in reset
   * - ``s_axis_iq_tdata``
     - in
     - ``[15:0]`` I, ``[31:16]`` Q, two's complement
   * - ``ctl``
     - ``bdg_fe_ctl_if.fe``
     - Start, profile, Doppler and window events from control
   * - ``win``
     - ``bdg_win_if.src``
     - Output samples and window tags to the capture ring

A sample is accepted in every clock where ``tvalid`` and ``tready`` are both
high, including the first clock after reset. The front end never stalls its
input.

Start
-----

``ctl.start`` latches ``ctl.prof``, ``ctl.doppler`` and ``ctl.doppler_rate``.
The sample accepted in the same clock as ``ctl.start``, or the first one after
it, is input sample ``k = 0`` of the new run. At that sample the NCO is
loaded, every filter state is cleared (as if all earlier inputs were zero),
the CIC and halfband decimation phases restart and the AGC gain returns to
unity. Outputs of samples taken before the start that are still in the
pipeline leave and carry no window tags unless a window is open. Their values
are not specified, because the stages they are still in already use the new
profile. Control cuts an open window at the start (Control, "Scheduled
window"), so in the block these outputs never fall in a window.
Until the first ``ctl.start`` after reset the front end emits no samples.

In the formulas below every index counts accepted samples of the current run,
and a value with a negative index is zero. ``floor`` rounds toward minus
infinity, and ``sat(n, v)`` clamps ``v`` to the ``n``-bit two's complement
range.

NCO and mixer
-------------

``ctl.doppler`` is the frequency to remove in cycles per input sample times
2^32, and ``ctl.doppler_rate`` its rate of change in cycles per sample squared
times 2^56, both signed. A positive value removes a positive frequency offset.
The NCO keeps a 56-bit frequency ``F`` and a 32-bit phase ``P``::

    F(0) = doppler * 2^24                  (mod 2^56)
    F(k+1) = F(k) + doppler_rate           (mod 2^56)
    P(0) = 0
    P(k+1) = P(k) + floor(F(k) / 2^24)     (mod 2^32)

The rate resolution is 2^-56 cycles per sample squared, which is 0.56 Hz/s
at 200 Msps. Input sample ``k`` (``x = xi + j xq``) is multiplied by
``exp(-j 2 pi P(k) / 2^32)``::

    mi(k) = floor((xi c + xq s + 2^14) / 2^15)
    mq(k) = floor((xq c - xi s + 2^14) / 2^15)

where ``c`` and ``s`` are the NCO's cosine and sine of ``2 pi P(k) / 2^32`` at
amplitude 32,767. The mixer output is 17 bits and never saturates.

The NCO computes ``c`` and ``s`` of a phase ``P`` from the quarter-wave table
``S(i) = round(32767 sin(2 pi i / 1024))``, ``i`` = 0 to 256, with a
first-order correction. With ``P`` split into the quadrant ``P[31:30]``, the
step ``i = P[29:22]`` and the residual ``r = P[21:9]``::

    d = S(i),  e = S(256 - i)
    quadrant 0:  s0 = d,   c0 = e
    quadrant 1:  s0 = e,   c0 = -d
    quadrant 2:  s0 = -d,  c0 = -e
    quadrant 3:  s0 = -e,  c0 = d
    a = floor(r * 51472 / 2^16)
    s = clamp(floor((s0 * 2^20 + 2^19 + c0 a) / 2^20), -32767, 32767)
    c = clamp(floor((c0 * 2^20 + 2^19 - 1 - s0 a) / 2^20), -32767, 32767)

``a`` is the residual angle in units of 2^-20 rad. At ``P = 0`` this gives
``c = 32767`` and ``s = 0``. The mixer's error power against the ideal
rotation, which bounds its largest spur, is given in the results table.

CIC and normalization
---------------------

The CIC has five integrators and five combs with a differential delay of one,
in 72-bit modular arithmetic, and decimates by ``R = prof.cic_ratio`` (1 to
2,048). Output ``n`` is taken after input ``n R + R - 1``::

    y(n) = sum over j = 0 .. 5 (R - 1) of h(j) m(n R + R - 1 - j)

where ``h`` are the coefficients of ``(1 + z^-1 + ... + z^-(R-1))^5``. The
gain is ``R^5``, and with ``R = 1`` the CIC passes its input unchanged. The
output is then normalized by the profile's shift (0 to 63) and gain (unsigned,
value ``cic_gain / 2^15``)::

    a(n) = sat(18, floor(y(n) / 2^cic_shift))
    b(n) = sat(18, floor((a(n) cic_gain + 2^14) / 2^15))

For unity gain at the FIR input, software picks ``cic_shift`` and
``cic_gain`` so that ``R^5 cic_gain / 2^(cic_shift + 15)`` is close to 1 (for
example ``R = 10``, ``cic_shift = 16``, ``cic_gain = 21475``). The FIR input
then has one bit more than the mixer output, so a full-scale input uses half
of its range.

Compensation FIR
----------------

The FIR has 33 symmetric taps. ``prof.fir_taps[i]`` (signed 18 bits, value
``t / 2^16``, so from -2 to just under 2) is tap ``i`` and tap ``32 - i`` for
``i`` from 0 to 15, and ``prof.fir_taps[16]`` is the centre tap. The taps
carry both the CIC droop compensation and the root-raised-cosine matched
filter, and run at 4 samples per symbol with the halfband on or 2 with it
off::

    f(n) = sat(18, floor((sum over i = 0 .. 32 of h(i) b(n - i) + 2^15) / 2^16))

The FIR computes every tap in parallel, because with ``R = 1`` its input can
arrive every clock.

Taps for PM bursts
~~~~~~~~~~~~~~~~~~

In a PM burst the front end runs at 4 samples per chip into the FIR and 2 per
chip after the halfband, so the subcarrier's fundamental sits at half the chip
rate, a quarter of the output sample rate. The carrier arm is at DC and the
data arm is a square wave whose harmonics lie at odd multiples of half the
chip rate. The FIR keeps the carrier and the fundamental with its data
sidebands and removes the third and higher harmonics, which the output rate
cannot carry. It is a least-squares lowpass, flat from DC to 0.75 of the chip
rate and stopped from 1.25 of the chip rate, with the same gain at DC and at
the fundamental so that the carrier and data arms keep their ratio.

The fundamental carries 8/pi^2 of the data arm's power, so the receiver gives
up 0.91 dB against a matched filter for the square wave. We accept this to
keep every unit at two samples per chip. PM figures are therefore referred to
``Es_f/N0 = (8/pi^2) sin^2(m) Es/N0``, with ``m`` the modulation index and
``Es`` the energy of a whole symbol.

``scripts/pm_fir_taps.py`` designs the taps and prints them with the response
at the points below. The table is its output at ``R = 1`` and a DC gain of
4.0 (sum of the 33 taps 262,144). At other CIC ratios ``--cic-ratio R`` folds
the inverse droop into the passband, and ``--dc-gain`` sets the level.

.. list-table:: PM taps, value / 2^16, tap ``i`` and ``32 - i``
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``fir_taps[i]``
     - -101
     - -161
     - 283
     - 603
     - -585
     - -1568
     - 1006
     - 3393
     - -1511
   * - i
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16 (centre)
     -
   * - ``fir_taps[i]``
     - -6622
     - 2036
     - 12450
     - -2499
     - -25068
     - 2818
     - 82492
     - 128212
     -

.. list-table:: Response of the PM taps at ``R = 1``, relative to DC
   :header-rows: 1

   * - Frequency (chip rates)
     - Response
   * - 0 to 0.75 (carrier, fundamental at 0.5)
     - within 0.02 dB
   * - 1.25 to 2.0 (third harmonic at 1.5)
     - -64.8 dB or lower

Halfband
--------

With ``prof.hb_enable`` set, a fixed 27-tap halfband decimates by two.
Output ``n`` is taken after FIR output ``2 n + 1``::

    g(n) = sat(18, floor((sum over i = 0 .. 26 of c(i) f(2 n + 1 - i) + 2^16) / 2^17))

.. list-table:: Halfband taps (value / 2^17, symmetric, ``c(26 - i) = c(i)``)
   :header-rows: 1

   * - i
     - 0
     - 2
     - 4
     - 6
     - 8
     - 10
     - 12
     - 13
   * - c(i)
     - 94
     - -393
     - 1123
     - -2624
     - 5558
     - -12047
     - 41067
     - 65536

All other taps are zero. The passband to 0.17 of the halfband's input rate is
flat within 0.02 dB and the band from 0.33 is at least 76 dB down. With
``hb_enable`` clear, ``g(n) = f(n)``.

AGC
---

The AGC scales ``g`` by a gain ``G`` (20 bits unsigned, gain ``G / 2^16``,
1.0 at the start) and rounds to the 12-bit output::

    yi(n) = sat(12, floor((gi(n) G + 2^21) / 2^22))

and likewise for Q. At unity gain the output is the 18-bit value scaled down
by 64. After each output sample, unless ``prof.agc_hold`` is set, the gain
moves toward the target level ``prof.agc_target`` of ``|yi| + |yq|``::

    e = agc_target - (|yi(n)| + |yq(n)|)
    G = clamp(G + floor(G e / 2^(12 + agc_shift)), 256, 2^20 - 1)

The update is pipelined. Counting clocks at the output, its timing is:

* the update after the output in clock ``t`` multiplies ``e`` by the gain
  that holds the updates of the outputs up to clock ``t - 6``, adds that step
  to the gain that holds the updates of every earlier output, and clamps;
* the output in clock ``u`` is scaled by the gain that holds the updates of
  the outputs up to clock ``u - 14``.

With outputs 6 or more clocks apart this is the formula above with one
``G``. With outputs closer together and the gain falling, the step comes from
a higher gain than the one it is added to, so the sum can be negative, and it
then clamps to 256. Outputs of samples taken before the start of a run
never reach the new run's gain, which moves only by the updates of its own
outputs. The loop settles to a mean ``|yi| + |yq|`` of ``agc_target`` with a
time constant of about ``2^(12 + agc_shift) / agc_target`` output samples.
With ``agc_hold`` set the gain stays at 1.0 for the whole run.

Window tags
-----------

The tags are applied at the output, so they need no alignment with the
filters. Control delays its window events by the profile's group delay
instead.

.. list-table::
   :header-rows: 1

   * - Event in clock t
     - Effect on ``win``
   * - ``ctl.open`` with ``open_id``
     - The first ``valid`` sample after clock ``t`` carries ``sow`` and
       ``burst_id = open_id``. From then on every ``valid`` sample carries
       ``in_win`` and the same ``burst_id``
   * - ``ctl.close`` or ``ctl.close_cut``
     - Samples after clock ``t`` carry no ``in_win``. ``eow`` is high in
       clock ``t + 1`` with ``cut = close_cut``
   * - ``ctl.open`` and ``ctl.close`` or ``ctl.close_cut`` together
     - The open window ends as above and a new one opens, so two windows that
       touch give an ``eow`` and a new ``sow``
   * - ``ctl.open`` alone while a window is open
     - As if ``ctl.close_cut`` had come in the same clock

``eow`` can share a clock with the next window's ``sow`` sample, and then
applies before it. Every opened window gets exactly one ``eow``, even when it
closed before its first output sample (it then has no ``sow``). ``burst_id``
is meaningful only on ``valid`` samples. A ``sow`` also has ``in_win`` set.

Group delay and settling
------------------------

The output sample that leaves the front end when input sample ``k`` is
accepted describes the signal around input sample ``k - D``, and it leaves
``L`` clocks after that input clock, with::

    D = 5 (R - 1) / 2 + 16 R + 13 R hb_enable     (input samples)

The profile's group delay register, which delays the window events, is
therefore ``round(D T) + L`` clocks, with ``T`` the input sample period in
clocks and ``L`` the pipeline latency. ``L`` is 57 clocks for every CIC
ratio, halfband, AGC and Doppler setting. For example, at ``R = 10`` with the
halfband on and 50 Msps (``T = 8.5``), ``D = 312.5`` samples and the group
delay is 2,713 clocks.

Because the filters start from a cleared state, the first output whose whole
span lies after the start leaves after ``5 (R - 1) + 32 R + 26 R hb_enable``
input samples, which is about twice ``D``. The AGC then needs a few time
constants to settle.

Resets
------

``rst_n`` clears the NCO, every filter, the AGC, the window state and the
output. ``s_axis_iq_tready`` is low in reset and high from the first clock
after it. Nothing is emitted until the next ``ctl.start``.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Pipeline latency ``L`` (57 clocks by rule, see Group delay and
       settling)
     - matched at R of 1, 3, 5, 7, 16, 100 and 2,048, halfband on and off
     - ``make test`` (``fe_filters``, ``fe_filters_wide``)
   * - Mixer error power against the ideal rotation, which bounds the largest
       NCO spur
     - -92.5 dBc or lower, largest single error 2.3 LSB of the 17-bit output
     - ``make test`` (``fe_nco``)
   * - Phase against the floating-point chirp over 4,000 samples
     - under 1e-5 cycles
     - ``make test`` (``fe_nco``)
   * - AGC settling to within 10 % of the target
     - within 10 % of the floating-point loop (for example 304 samples against
       311 at ``agc_shift = 4``), final level within 0.6 % of the target
     - ``make test`` (``fe_agc``)

The spur figure is a bound, not a spectrum: the error power includes the
mixer's own rounding, and no single spur can exceed it.
