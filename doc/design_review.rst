Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked as a concrete case,
and the plan was changed. A second reading of the plan added the cases marked
R2. The last column names the test or run that covers each case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Window k closes and window k+1 opens in the same clock. A plain
       in-window flag stays high, the ring sees one window, and burst k+1
       gets no acquisition and no status record.
     - critical
     - The front end marks the first sample of each window with a
       start-of-window tag and the burst id. The ring keeps a queue of window
       boundaries, and each window starts on a new ring word.
     - not yet built
   * - DR-2
     - Host backpressure delays burst n until window n+1 is being written.
       Burst done for n then closes window n+1, which is truncated.
     - critical
     - Burst done carries the burst id, and the ring stops writing only the
       window with that id.
     - not yet built
   * - DR-3
     - With two codewords the carrier loop knows only the modulation after
       the header, cannot place the second unique word, and a slip in
       codeword 1 corrupts codeword 2 unseen.
     - critical
     - The header result carries the modulation, the codewords per burst and
       the payload symbols per codeword.
     - not yet built
   * - DR-4
     - An 8 KB frame ring with 2,200 bytes free gets two 2,080-byte records.
       A fit check against the head, which moves only on B responses, lets
       the second record overwrite frames the host has not read.
     - critical
     - A per-ring issue pointer moves when a record is accepted and is checked
       against the tail. The head follows the OKAY responses.
     - not yet built
   * - DR-5
     - At segment lengths of 16 or less, 32/L lanes close a segment in the
       same clock, but the corner turn took one write per clock.
     - major
     - The corner turn is four single-port banks by lane / 16.
     - not yet built
   * - DR-6
     - Software rewrites a modcod entry or a code while earlier bursts are in
       the ring or the decoder, and they decode with the wrong code.
     - critical
     - The modcod table has two pages, the page is latched at window open, and
       a per-page in-flight count tells software when a page is free.
     - not yet built
   * - DR-7
     - A bus error and a DMA reset leave the DMA in the middle of a 130-beat
       record, which it then takes as a new record. A receive reset can leave
       issued AWs without their W beats.
     - critical
     - Records are the unit between output and DMA. An AW is issued only when
       its beats are buffered, records are retained until their last OKAY and
       sent again after a DMA reset, and a receive reset drops a partial
       record once its issued bursts complete.
     - not yet built
   * - DR-8
     - P = 8,192 with N = 1,024 at 50 Msym/s is legal, but its acquisition is
       longer than a one-codeword burst, so back-to-back bursts build a backlog.
     - major
     - No hardware change. The specification gives the acquisition time and
       the profiles that sustain back-to-back bursts, and others report
       overrun.
     - not yet built
   * - DR-9
     - The window ignored the front-end group delay, so time tags were late
       and a burst at the end of the timing window was missed.
     - major
     - The window opens one group delay after the entry's start, the
       decimation phase resets at the start, and the time tag is taken from
       the start.
     - not yet built
   * - DR-10
     - A preamble at hypothesis 0 made the replay start before the window and
       moved release backwards.
     - major
     - Release never moves backwards, and the replay starts no earlier than
       the window's first sample, with zeros for the lead-in.
     - ``make model`` (ring_banks, release monotonic); unit test not yet built
   * - DR-11
     - With short layers, writes from two layers back were still in flight
       when a read reached them, and the decoder read stale posteriors.
     - critical
     - A read stalls while any write to that word is in flight, from any
       layer.
     - ``make model`` (decoder_hazard); unit test not yet built
   * - DR-12
     - The banks need a read and a write every clock, and a single-port bank
       would halve decoder throughput.
     - major
     - The banks stay 1R1W behind the wrapper and are tiled from register-file
       macros.
     - RAM wrapper (``bdg_ram_1r1w_tiled``); synthesis report not yet run
   * - DR-13
     - Near full, the writer's packed word could share a RAM word with
       unreplayed samples of the previous lap and destroy them.
     - critical
     - Fullness is judged in whole words, the writer never writes at or past
       release, and each window starts on a new word.
     - ``make model`` (ring_banks); unit test not yet built
   * - DR-14
     - A rate-1/2 code with k = 16,384 and Z of at most 1,024 needs at least
       17 base rows, over the requirements' 16.
     - major
     - The table and decoder take up to 24 rows by 48 columns.
     - not yet built
   * - R2-1
     - A 16 x 48 code with Z = 1,024 is legal and gives a 4,124-byte frame
       record, larger than a 4 KB retain buffer, so the DMA waits for ever.
     - critical
     - The retain buffer holds two of the largest legal records (47
       information column blocks of 1,024 bits).
     - not yet built
   * - R2-2
     - A window closed early or cut by overrun holds fewer samples than the
       search reads, and acquisition waits for ever or reads the next burst.
     - critical
     - The ring returns zeros past a closed window's stored end, so every pass
       completes.
     - ``make model`` (ring_banks); unit test not yet built
   * - R2-3
     - The data-aided loop pulls a slipped phase back during the unique word
       while the correlator measures it, and the rotation then over-corrects.
     - critical
     - The loop's phase-error input is held at zero during each unique word,
       and tracking resumes after the measured rotation is applied.
     - not yet built
   * - R2-4
     - With the window queue full, windows keep opening by time alone and a
       burst loses its record.
     - critical
     - Control opens an entry only after the ring accepts its descriptor,
       which reserves a queue slot. Otherwise the entry waits at the head and
       is reported missed if its start passes.
     - not yet built
   * - R2-5
     - Samples after an overrun gap are joined to those before it, so time
       tags and unique-word positions are wrong.
     - major
     - After the first dropped sample the rest of the window is not stored,
       so stored samples are never joined across a gap. Later codewords of
       that burst are erased and flagged truncated.
     - ``make model`` (ring_banks); unit test not yet built
   * - M-1
     - The protocol model found a deadlock: the demapper waited for the ring
       to take burst done while the ring waited for room on the replay link.
     - critical
     - The ring accepts burst done in any state and sends END when the link
       has room.
     - ``make model`` (ring_banks); unit test not yet built
