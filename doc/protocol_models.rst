Protocol models
===============

Two Murphi models check the parts of the design where ordering and ownership
matter most. ``make model`` builds them with rumur and runs each to
completion. They run outside CI and take seconds each.

Capture ring, replay and banks
------------------------------

``model/ring_banks.m`` holds three bursts, a ring of three words of two
samples, a window queue of two slots, windows of four samples, a replay
lead-in of one sample, two samples in flight between the replay and the
demapper, three banks and token queues of two between the bank units. Each
window is opened by control (or taken as missed), its samples arrive in real
time and can never wait, the writer packs them into whole words, acquisition
reads the window and reports a detection with the preamble at one of two
positions or none, the replay runs from the preamble minus the lead-in, the
demapper raises burst done after two samples, and the LLR, decoder and output
units pass the bursts through the banks in order.

It checks that no stored sample is overwritten before its burst's replay has
passed it, that acquisition and replay read exactly the sample they expect
(so nothing is replayed twice or skipped), that release never passes the
writer, that every bank has exactly one owner, that frames and status records
leave in burst order with exact counts, that every burst gets its status
record (a liveness property), and that no state is stuck. The state space is
about 565,000 states.

What the model had to decide, now in the specification:

* Burst done is always accepted by the ring. The first version let the
  demapper wait until the ring took burst done, while the ring waited for room
  on the replay link to send END, and the demapper had stopped taking samples.
  The model found this deadlock. The ring now records burst done at once and
  sends END when the link accepts it (Links between units, Burst links).
* A window whose first samples arrive while the previous window's last partial
  word is still waiting for the ring starts one word later, and with no room
  those samples are dropped and counted as overrun.
* After the first dropped sample the rest of the window is not stored, and
  readers get zeros past the stored end, so acquisition and the replay always
  finish.

The replay releases each word once it has sent the word's last sample. The
ring releases a word earlier, two clocks after it reads the word from the
RAM, so the model checks a later release than the ring makes. Acquisition reads every sample of its window before its
result, so a window of the model always fits in the ring. The early release
is therefore checked against the next window's writer and acquisition, but
no window laps the ring during its own replay. That case is covered by the
capture ring unit tests of long windows and by ``top_long_burst_ring8k``.

The model leaves out the sample values, the window timing against the time
counter, receive and DMA resets, the DMA and the host ring, multiple
acquisition passes, and bursts with more than one codeword.

Decoder read-to-write pipeline
------------------------------

``model/decoder_hazard.m`` runs the decoder's posterior accesses cycle by
cycle for every code of three layers over three columns with two words each
and layer degrees of one or two, for two iterations. Each sub-block reads one
word per edge, its writes start a fixed latency after its last read and retire
one per clock, and a read stalls while any write to the same word is in
flight, from any layer. It checks that every read sees the value of every
earlier write in the sequential layered order, that no write is lost, and that
the decode finishes. With the stall removed the model reports a stale read at
once. It covers about one million states.

It leaves out the message arithmetic, the check-message RAM, early
termination, and codes with more than two words per column.

Results
-------

``make model JOBS=1`` ran on the models of commit ``091a0eb``, after the PM
mode landed, with one checker thread a model (rumur v2025.02.02) on a
machine shared with other jobs. Both models ran to completion:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Properties
     - Result
     - Time
   * - ``ring_banks``
     - 564,897
     - 1,416,659
     - 3 invariants, 1 liveness property, 4 assertions and 19 error checks
       in the rules, the deadlock check
     - no error found
     - 15 s
   * - ``decoder_hazard``
     - 1,000,740
     - 1,000,740
     - 1 invariant, 1 liveness property, 1 assertion and 1 error check in
       the rules, the deadlock check
     - no error found
     - 9 s

The target took 37 s in all, with the generation and compilation of both
checkers. The target passes only where the checker exits 0 and reports no
error within ``LIMIT`` (300 s).

The models were not changed for the PM mode. Its RTL changes are in the
control, acquisition, timing, carrier, demapper and output units, and the RTL
of the capture ring, the LLR unit and the decoder is that of the release.
Note that a detected burst
in ``ring_banks`` always yields one codeword. The model therefore has no burst
that is replayed and then ended by the demapper without frames, which is what
the PM mode does with a PM burst whose header names a QPSK entry. At the top
level ``top_pm_qpsk_header`` runs that case, but no model checks the ring and
bank protocol for it (known issue ``model_ring_burst_without_frames``).

Counterexamples as tests
------------------------

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Test
   * - Burst done while the replay link is stalled
     - capture ring unit test with burst done during replay backpressure
       (listed in the test plan)
   * - Window opening while the previous partial word waits
     - capture ring unit test with touching windows
