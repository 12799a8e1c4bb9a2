Protocol models
===============

Two Murphi models check the parts of the design where ordering and ownership
matter most. ``make model`` builds them with rumur and runs each to
completion. They run outside CI. ``ring_banks`` takes a few minutes and
``decoder_hazard`` a few seconds.

Capture ring, replay and banks
------------------------------

``model/ring_banks.m`` holds three bursts, a ring of three words of two
samples, a window queue of two slots, windows of four samples, a replay
lead-in of one sample, two samples in flight between the replay and the
demapper, three banks and token queues of two between the bank units. Each
window is opened by control (or taken as missed), its samples arrive in real
time and can never wait, the writer packs them into whole words, acquisition
reads the window and reports a detection with the preamble at one of two
positions or none, and the replay runs from the preamble minus the lead-in.

The demapper decodes the header from the first sample at the preamble, and
the model tries every answer: two codewords, one, or none. A burst with no
codeword stands for an empty modcod entry and for a QPSK entry in a PM burst,
which look the same to the ring and the banks. The demapper aborts such a
burst with burst done at once, drops the rest of its samples and sends the
LLR unit a START and an END with nothing between. A burst with codewords gets
burst done after one more sample per codeword. If END comes before the header
is complete, the header is decoded from what arrived, again with all three
answers, and burst done still follows the END as the specification asks. The
ring must ignore that late burst done, because the replay of that burst has
ended and the next burst may already be replaying. A detected burst whose
replay would start at or past its stored samples gets a START with ``skip``
set and no data, and no codeword.

The LLR unit fills one bank per codeword, the decoder decodes it in place, and
the output unit holds the bank while it drains it, so all three banks can be
in use at once.

It checks that no stored sample is overwritten before its burst's replay has
passed it, that acquisition and replay read exactly the sample they expect
(so nothing is replayed twice or skipped), that release never passes the
writer, that every bank has exactly one owner, that frames and status records
leave in burst order, that every burst gets its status record (a liveness
property), and that no state is stuck. With bursts of two codewords and of
none it also checks the following:

* Each status record counts exactly the codewords its header named, so none
  for an aborted, skipped, missed or undetected burst.
* The banks in use always equal the codewords filled and not yet drained, no
  burst fills more banks than its codewords, and every bank is free once the
  last status record is out.
* The window of every ended burst is released up to its last stored word.
* No data follows a START with ``skip`` set.
* A burst reaches its END before the demapper has every sample it needs only
  when the replay has sent all its stored samples, so a late burst done never
  cuts the next burst short.

Six cover properties make the checker fail if a case is never reached: a
burst aborted at its header and a burst whose header arrived incomplete, each
with its status record, a burst with two frames, a detected burst skipped at
replay, a late burst done while the next burst replays, and all three banks in
use. The state space is about 7.1 million states.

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
acquisition passes, and bursts with more than two codewords. The timing and
carrier units are left out too, so the demapper takes the replay's samples
directly and the carrier unit's header result is not modelled. The status
record carries only its frame count, so the ``empty entry``, ``QPSK in PM``
and ``truncated`` bits are not checked by the model.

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

``make model JOBS=2`` ran on the models of commit ``6a638e6``, with two
checker threads a model (rumur v2025.02.02), on a machine shared with other
jobs (load average about 30 on eight cores). Both models ran to completion:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Properties
     - Result
     - Time
   * - ``ring_banks``
     - 7,064,325
     - 18,250,321
     - 7 invariants, 1 liveness property, 6 cover properties, 4 assertions
       and 23 error checks in the rules, the deadlock check
     - no error found, every cover property reached
     - 196 s
   * - ``decoder_hazard``
     - 1,000,740
     - 1,000,740
     - 1 invariant, 1 liveness property, 1 assertion and 1 error check in
       the rules, the deadlock check
     - no error found
     - 6 s

The target took 219 s in all, with the generation and compilation of both
checkers. The target passes only where the checker exits 0 and reports no
error within ``LIMIT`` (300 s). Of the 196 s of ``ring_banks``, 89 s went to
the search with two threads and the rest to the liveness proof, which ran on
one core. With one thread (``make -C model ring_banks THREADS=1``) the same
model passed in 272 s under the same load, 146 s of it in the search, which
leaves little room under ``LIMIT`` (known issue ``model_ring_banks_time``).

The PM mode did not change the RTL of the capture ring, the LLR unit or the
decoder. It does end some replayed bursts with no frames (a PM burst whose
header names a QPSK entry), which ``ring_banks`` covers as a burst with no
codeword. At the top level ``top_pm_qpsk_header`` runs that case.

Planted faults
--------------

``make model-faults`` applies each of the deliberate test bugs below to its
own copy of ``ring_banks.m`` in the build folder and runs the checker on it.
The model itself holds none of them. The target passes only when the checker
reports an error for every bug within ``LIMIT``. ``make model-faults
JOBS=1`` ran on commit ``6a638e6`` with one checker thread and found all five
in 60 s in all, each checker stopping within 1 s. The states are those the checker
had reached when it stopped at the error.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Change in the copy
     - Found by
     - States
   * - ``frameless_takes_bank``
     - a burst whose header names no codeword still fills a bank
     - invariant "a burst takes no more banks than its codewords"
     - 3,057
   * - ``frameless_status_skipped``
     - the output unit writes no status record for a burst without frames
     - error check "record out of burst order"
     - 25,772
   * - ``done_id_ignored``
     - the ring stops the running replay on a burst done for any burst id
     - error check "burst ended before its stored samples"
     - 28,769
   * - ``frameless_moves_fill_pointer``
     - the LLR unit steps its fill pointer for a burst without codewords
     - error check "decoder takes a bank out of order"
     - 27,771
   * - ``end_keeps_window``
     - the ring does not release the window when the burst's END leaves
     - invariant "the window of an ended burst is released"
     - 317

A bug that replays a detected burst after a START with ``skip`` set is not in
the table. The ring sets ``skip`` only when no stored sample is left to send,
so in this model such a copy behaves exactly like the original.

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
