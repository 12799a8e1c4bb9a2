Demapper and header decoder
===========================

The demapper (dmp) takes the carrier unit's symbols, decodes the header,
looks up the modcod entry, estimates Es/N0 and turns payload symbols into
6-bit LLRs for the LLR unit. It also tells the capture ring when it has every
symbol of a burst.

Burst layout and counts
-----------------------

Symbol j of a burst is counted from preamble symbol 0. With P the preamble
length (``prof.acq.preamble_len``), H = P + 128, C the entry's codewords and
S the payload symbols per codeword, the burst has P + 128 + C (64 + S)
symbols. The transmitted bits per codeword and S are::

    n_tx = (cols - popcount(punct_mask)) x 64 x lift_m
    S    = n_tx / (2 for QPSK, 1 for BPSK)

The demapper sends burst done (``bdg_done_if``, with the burst id) as soon as
the last symbol of the burst is in, and drops every symbol after it.

Header decoding
---------------

The in-phase rails of the four header repetitions are summed,
y_i = sum over r of z_i[P + 32 r + i] for i from 0 to 31 (18 bits, a missing
symbol counts 0). The 32-point Walsh-Hadamard transform
W[a] = sum over i of y_i (-1)^parity(a & i) is computed exactly, and a is
the index of the largest abs(W[a]), the lowest a on a tie. The modcod index is
h = 2 a + (1 when W[a] < 0, else 0). ``res.hdr_margin`` is
min(65,535, (abs(W[a]) - abs(W[b])) >> 6), where abs(W[b]) is the largest magnitude
among the other 31 indices.

The entry is read once per burst over ``modcod_rd`` at address
{``page``, h}. The demapper accepts all 128 header symbols without waiting,
then sends the header result to the carrier unit and the START to the LLR
unit:

.. list-table::
   :header-rows: 1

   * - Entry
     - Header result
     - START to llr
     - Flags on END
   * - ``valid`` = 1
     - ``qpsk``, ``codewords``, ``payload_symbols`` = S
     - ``modcod_index`` = h, ``modcod`` = entry
     - none
   * - ``valid`` = 0
     - ``abort_burst``
     - ``skip`` set, ``modcod_index`` = h
     - ``empty_entry``
   * - ``valid`` = 1 and ``qpsk`` = 1 in a PM burst
     - ``abort_burst``
     - ``skip`` set, ``modcod_index`` = h
     - ``pm_qpsk``

A burst is a PM burst when ``prof.carrier.mode`` of its START is PM. Its
symbols reach the demapper one per symbol, in the same format as in PSK,
because the carrier unit has already combined the chips, so everything on
this page counts symbols. A PM burst is always BPSK, and a QPSK entry in one
is aborted exactly like an empty entry, except that it sets ``pm_qpsk``
instead of ``empty_entry``. The header result of an aborted burst carries
``codewords`` = 0.

After an abort the demapper sends burst done and drops every symbol until
END. A header result is sent only when all 128 header symbols arrived. If END
comes earlier, the header is decoded from what arrived and no header result
is sent. A START with ``skip`` set from the carrier unit is passed on, and
its END follows with no data and no burst done.

SNR estimates
-------------

Both estimates are Es/N0 as an unsigned linear ratio in Q8.8 (256 is 0 dB),
saturated to 65,535. A noise estimate of 0 or less gives 65,535 and a
negative signal estimate gives 0.

The preamble estimate is data-aided over symbols P - N to P - 1 with
N = P - floor(P / 2) and a_j the known preamble symbol. A PSK burst uses the
in-phase rail only::

    S1 = sum a_j z_i,j      S2 = sum (z_i,j^2 + z_q,j^2)
    snr_pre = S1^2 / (N S2 - S1^2)
    A = abs(S1) / N         N0 = S2 / N - A^2

A PM burst uses the complex amplitude over the same window (with S2 as
above), so a carrier phase error that is steady over the window costs
nothing. The in-phase form would keep only cos^2 of the signal and count the
rest as noise, which at 0.6 rad and Es/N0 = 1.5 dB puts it 3.3 dB low::

    S1i = sum a_j z_i,j     S1q = sum a_j z_q,j     M = S1i^2 + S1q^2
    snr_pre = (M - S2) / (N S2 - M)
    Es = (M - S2) / (N (N - 1))     N0 = (N S2 - M) / (N (N - 1))
    A = sqrt(Es)

With noise of N0 per symbol over both rails, M is N^2 Es + N N0 and S2 is
N (Es + N0) in expectation, so we subtract S2 once from M and both Es and N0
are unbiased. M - S2 is negative only when the SNR is far below any usable
point (under about 1 / N). We then take Es as 0, so snr_pre is 0 and the
gain of the first two payload blocks is 0, which makes their LLRs zero.

The payload estimate is M2M4 over blocks of B = 2^max(7, m2m4_log2)
consecutive payload symbols, counted across codewords with the unique words
skipped. A partial block at the end of the burst is not used::

    M2 = mean abs(z)^2     M4 = mean abs(z)^4
    Es = sqrt(max(0, 2 M2^2 - M4))     N0 = M2 - Es     A = sqrt(Es)

``res.snr_pay`` is Es / N0 of the last complete block, or 0 when there was
none. A block whose estimate has Es <= 0 or N0 <= 0 gives no new gain, and
the gain in use stays. ``res.snr_pre`` is filled on every burst that reached the header.

LLR scaling
-----------

The rail value v of a payload symbol gives the LLR::

    L = sat31(round(v x G))
    G = 4 A / N0 x llr_scale / 16            (BPSK)
    G = 4 A / N0 x llr_scale / 16 / sqrt(2)  (QPSK)

with A and N0 from the estimate in use, so for the preamble estimate of a PM
burst G = 4 sqrt((M - S2) N (N - 1)) / (N S2 - M) x llr_scale / 16. Here
round takes the nearest integer with halves toward plus infinity and
sat31 clips to -31 to +31. With llr_scale = 16 the LLR is in natural units,
so one LSB is one nat. A BPSK symbol gives one LLR from z_i and a QPSK symbol
gives two, that of z_i first. Positive means bit 0.

The gain for payload block b comes from the preamble estimate for b = 0 and
b = 1, and from the M2M4 estimate of block b - 2 after that, so the estimate
has a whole block's time to be computed. A unique word does not end a block.
The arithmetic is done in floating point with 18-bit mantissas (square root
and reciprocal sequential, without a divider). The SNR values are within 1%
(or 2 LSB) of the formulas above, and an LLR within 1 of the formula's
value, in both carrier modes. The
block sums use abs(z)^2 with its 12 low bits dropped for the fourth moment.

Truncated bursts
----------------

If END arrives before the last symbol, the demapper sets
``flags.truncated``, sends burst done if it had not yet, and passes END to the
LLR unit right after the LLRs of the symbols that did arrive. It sends no LLR
for a missing symbol, so the link then carries fewer than C x n_tx LLRs and
the first LLR that is missing marks where the erasure starts. The LLR unit
fills the rest of the burst with zero LLRs and sets ``truncated`` in the CW
token of every codeword that lacks at least one LLR (LLR banks and decoder,
section "Filling a bank"), and the output unit copies it into the frame
record. A QPSK symbol gives both of its LLRs or neither.

Where END comes decides which codewords are flagged:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - END comes
     - LLRs sent
     - Codewords with ``truncated``
   * - during the preamble or the header
     - none
     - all C
   * - during the unique word of codeword c
     - codewords 0 to c - 1
     - c to C - 1
   * - after s of the S payload symbols of codeword c (0 < s < S)
     - codewords 0 to c - 1 and s symbols' worth of codeword c
     - c to C - 1
   * - right after the last payload symbol of codeword c, c < C - 1
     - codewords 0 to c
     - c + 1 to C - 1
   * - after the last symbol of the burst
     - all C x n_tx
     - none, and ``flags.truncated`` stays clear

When END comes during the preamble or the header, the header is decoded from
what arrived (a missing symbol counts 0) and the entry it names is read as
usual, but no header result is sent. If that entry is empty, or QPSK in a PM
burst, the START has ``skip`` set and no codeword follows. Otherwise the
START carries the entry and no LLRs, so the LLR unit delivers all C codewords
as zeros with ``truncated`` set. In every case ``flags.truncated`` is set on
END. The end of a unique word is not a codeword boundary for this purpose,
because codeword c starts with its unique word: END right after the last
payload symbol of codeword c leaves codeword c whole, and END anywhere in the
next unique word has the same effect.

Outputs on END
--------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``res.snr_pre``
     - preamble Es/N0, linear Q8.8
   * - ``res.snr_pay``
     - payload Es/N0 of the last complete M2M4 block, linear Q8.8
   * - ``res.hdr_margin``
     - header decision margin as above
   * - ``flags.empty_entry``
     - the header named an entry with ``valid`` = 0
   * - ``flags.pm_qpsk``
     - the header of a PM burst named a valid entry with ``qpsk`` = 1
   * - ``flags.truncated``
     - END came before the last symbol

Burst done
----------

Burst done is sent once for every burst whose START did not have ``skip``
set: when the last symbol is in, when the header aborts, or when END comes
first, whichever is earliest. The demapper's next START is not taken until
that burst's done and END have been accepted.

Resets
------

``rst_n`` returns the demapper to idle. While it is low no beat, descriptor,
header result, burst done or table read is accepted or presented. The cycle
after it rises a START is accepted.
