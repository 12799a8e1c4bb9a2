Frame and status records
========================

The output unit turns every decoded codeword into a frame record and every
burst into one status record, and the DMA writes them into the frame ring and
the status ring. Both kinds start with a header of 32-bit words stored
little-endian, so byte 0 of a record is bits 7 to 0 of its first word. Every
record is a whole number of 16-byte beats and starts on a 16-byte boundary
of its ring. Byte 3 tells the two kinds apart (``0xF5`` for a frame, ``0x5A``
for a status record). Reserved bits are written as zero.

Frame record
------------

A frame record is a 32-byte header followed by the information block of the
codeword, k / 8 bytes, exactly as decoded and derandomized: the payload of
k / 8 - 4 bytes and then the CRC as it was received. The block is padded with
zero bytes to a multiple of 16. Here k = ``info_cols`` x Z and Z = 64 x
``lift_m``, both from the modcod entry in the burst's START descriptor. A
frame is delivered whether or not its CRC and parity checks passed.

.. list-table:: Frame record header
   :header-rows: 1
   :widths: 10 10 30 50

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - 7:0
     - burst id
     - ``burst_id`` of the burst
   * -
     - 11:8
     - entry
     - schedule entry
   * -
     - 13:12
     - profile
     - receive profile
   * -
     - 14
     - page
     - modcod page latched at window open
   * -
     - 21:16
     - modcod index
     - index decoded from the header
   * -
     - 31:24
     - type
     - ``0xF5``
   * - 0x04
     - 5:0
     - codeword index
     - codeword within the burst, from 0
   * -
     - 11:6
     - codewords
     - C, the codewords per burst of the modcod entry
   * -
     - 12
     - CRC ok
     - computed CRC equals received CRC
   * -
     - 13
     - parity ok
     - the decoder ended on a valid codeword
   * -
     - 14
     - truncated
     - at least one LLR of the codeword was erased because the burst ended
       early (``truncated`` of the CW token)
   * -
     - 15
     - overrun
     - ``flags.overrun`` of the burst's START descriptor
   * -
     - 21:16
     - iterations
     - decoder iterations used
   * - 0x08
     - 15:0
     - payload bytes
     - k / 8 - 4
   * -
     - 31:16
     - record bytes
     - 32 + k / 8 rounded up to a multiple of 16
   * - 0x0C
     - 31:0
     - frame sequence
     - number of frame records sent before this one since reset
   * - 0x10
     - 31:0
     - received CRC
     - the last four bytes of the block, little-endian
   * - 0x14
     - 31:0
     - computed CRC
     - CRC-32 of the payload bytes as zlib computes it
   * - 0x18
     - 31:0
     - arrival time, low
     - ``acq.arrival_time`` bits 31 to 0 from the START descriptor
   * - 0x1C
     - 31:0
     - arrival time, high
     - ``acq.arrival_time`` bits 63 to 32
   * - 0x20
     -
     - information block
     - k / 8 bytes, then zeros up to the record length

Byte n of the information block holds information bits 8n (bit 0 of the
byte) to 8n + 7 after derandomization, with the bit numbering and the
derandomizer of the burst format (Codeword bit order, and Information block,
CRC and randomization). The derandomizer restarts from ``derand_seed`` for
every codeword. The output unit samples ``derand_poly`` and ``derand_seed``
when it takes the burst's START token, so a register write takes effect from
the next burst on.

When a burst's window ends before its last symbol, the demapper stops its
LLR stream where the symbols ran out and the LLR unit fills the rest with
zero LLRs, so every codeword of the entry still gets a frame record. The
frame record's ``truncated`` is set for every codeword that lacks at least
one LLR, and the burst's status record has ``truncated`` set. The decoder
takes the zero LLRs as erasures, and the CRC flag shows whether a flagged
codeword was still recovered. The parity flag alone does not, because a
codeword that got no LLR at all decodes to the all-zero word, which meets
every parity check, in one iteration. Its record therefore reads parity ok
set, and the status record's "frames parity ok" counts it, while its CRC ok
is clear unless the derandomized zero block happens to end in its own CRC.
Software should judge a truncated frame by CRC ok. For example, with three codewords and
a window that ends inside the payload of the second, the first frame record
has ``truncated`` clear and the second and third have it set. A window that
ends in the second codeword's unique word, or right after the first
codeword's last payload symbol, gives the same flags. A window that ends in
the header, where what arrived still decodes to this entry, flags all three.
Which codewords are flagged for each place END can come is given in Demapper
and header decoder, section "Truncated bursts".

For example the 1,024-bit rate-1/2 code with Z = 128 (``info_cols`` = 8,
``lift_m`` = 2) gives k / 8 = 128 bytes, a payload of 124 bytes, and a
160-byte record of 10 beats. The largest legal record has 47 information
column blocks of Z = 1,024, which is 32 + 6,016 = 6,048 bytes (378 beats).

Status record
-------------

Each burst gets one 64-byte status record after its last frame record, built
from the burst's END descriptor, also for a burst with no frames (missed,
configuration error, no detection, empty modcod entry, QPSK entry in a PM
burst).

.. list-table:: Status record
   :header-rows: 1
   :widths: 10 10 30 50

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - 7:0
     - burst id
     - ``burst_id``
   * -
     - 11:8
     - entry
     - schedule entry
   * -
     - 13:12
     - profile
     - receive profile
   * -
     - 14
     - page
     - modcod page
   * -
     - 21:16
     - modcod index
     - ``modcod_index`` (0 when no header was decoded)
   * -
     - 31:24
     - type
     - ``0x5A``
   * - 0x04
     - 0
     - missed
     - entry start had passed when it reached the head of the schedule
   * -
     - 1
     - config error
     - invalid profile
   * -
     - 2
     - window cut
     - window closed early by the next entry
   * -
     - 3
     - overrun
     - window samples were dropped because the capture ring was full
   * -
     - 4
     - no detection
     - acquisition found no preamble
   * -
     - 5
     - empty entry
     - the header pointed at an empty modcod entry
   * -
     - 6
     - truncated
     - the window ended before the burst
   * -
     - 7
     - slip
     - at least one cycle slip was counted
   * -
     - 8
     - detect
     - ``acq.detect``
   * -
     - 9
     - locked
     - ``res.locked``
   * -
     - 15:10
     - frames
     - frame records sent for this burst
   * -
     - 21:16
     - frames CRC ok
     - frame records of this burst with CRC ok set
   * -
     - 27:22
     - frames parity ok
     - frame records of this burst with parity ok set
   * -
     - 28
     - QPSK in PM
     - ``flags.pm_qpsk``, the header of a PM burst pointed at a QPSK entry
   * -
     - 29
     - carrier mode
     - ``prof.carrier.mode`` of the burst, 1 for PM
   * - 0x08
     - 15:0
     - status sequence
     - number of status records sent before this one since reset
   * -
     - 31:16
     - header margin
     - ``res.hdr_margin``
   * - 0x0C
     - 31:0
     - dropped samples
     - ``res.overrun_count``
   * - 0x10
     - 31:0
     - window time, low
     - ``win_time`` bits 31 to 0
   * - 0x14
     - 31:0
     - window time, high
     - ``win_time`` bits 63 to 32
   * - 0x18
     - 31:0
     - arrival offset
     - ``acq.arrival_time - win_time``, modulo 2^32
   * - 0x1C
     - 31:0
     - peak
     - ``acq.peak``
   * - 0x20
     - 31:0
     - noise
     - ``acq.noise``
   * - 0x24
     - 9:0
     - peak bin
     - ``acq.peak_bin``
   * -
     - 20:10
     - peak hypothesis
     - ``acq.peak_hyp``
   * -
     - 31:24
     - slips
     - ``res.slips``
   * - 0x28
     - 16:0
     - index
     - ``acq.index``, ring index of the preamble start
   * -
     - 31:24
     - index fraction
     - ``acq.index_frac``
   * - 0x2C
     - 31:0
     - frequency
     - ``acq.freq``
   * - 0x30
     - 15:0
     - phase
     - ``acq.phase``
   * -
     - 31:16
     - amplitude
     - ``acq.amplitude``
   * - 0x34
     - 15:0
     - SNR, preamble
     - ``res.snr_pre``
   * -
     - 31:16
     - SNR, payload
     - ``res.snr_pay``
   * - 0x38
     - 31:0
     - carrier frequency
     - ``res.pll_freq``
   * - 0x3C
     - 31:0
     - timing rate
     - ``res.tim_rate``

The arrival time is given as an offset because it is always within 2^32
clocks of the window start, and the window time is the one that means
something when nothing was detected. The host gets the arrival time as the
window time plus the offset (64-bit add).

Both sequence numbers start at zero after ``rst_n`` and after the receive
reset, and wrap (the frame sequence at 2^32, the status sequence at 2^16). A
gap in either one tells the host that records were dropped by a receive
reset.

Record stream and events
------------------------

Records pass to the DMA as 128-bit beats in record order, byte 0 of the
record in bits 7 to 0 of its first beat. Every beat carries the ring
(``RING_FRAME`` or ``RING_STATUS``), ``first`` and ``last`` flags and the
record length in beats. A frame record is 2 + ceil(k / 128) beats and a
status record 4 beats.

The output unit pulses its event lines for one clock, in the clock after the
DMA accepts the last beat of a record.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses with
   * - ``frame``
     - every frame record
   * - ``frame_crc_fail``
     - a frame record with CRC ok clear
   * - ``frame_parity_fail``
     - a frame record with parity ok clear
   * - ``status``
     - every status record
   * - ``status_page``
     - ``status``, set to the record's page bit

Output unit timing
------------------

For each burst the output unit spends 33 clocks after the START token
setting up its derandomizer. For each codeword it reads the N =
``info_cols`` x ``lift_m`` information words of the bank twice, once to
check the CRC and once to send the block, one word per clock. It then frees
the bank, so a codeword takes about 2N + 12 clocks when the DMA keeps up,
which is 32 information bits per clock. The unit takes one token at a time
and holds ``ready`` low while it works on one. The receive reset clears the
unit, and ``ready`` stays low while it is held.
