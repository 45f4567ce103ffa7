Air interface
=============

Dover-RX receives an OFDM waveform of our own design. It borrows the numerology of the
familiar 20 MHz wireless LAN parameter table (64-point FFT, 52 used subcarriers, 4.0 us
symbol) and fixes its own training sequences, cover matrix, pilots, scrambler, interleaver and
header. Everything on this page is final. The reference model implements exactly these rules,
and the RTL is built against them.

Numerology
----------

Normal mode runs at 20 MS/s. Narrow mode is the same waveform at 10 MS/s, so every time
doubles while every sample count stays the same. The transceiver delivers 20 MS/s in both
modes, and in narrow mode the front end decimates by 2 with a half-band filter. The reference
model generates a narrow-mode waveform at 10 MS/s and interpolates it by 2 to 20 MS/s
(``scipy.signal.resample_poly``) before the channel.

=======================  ================  ================
Parameter                Normal mode       Narrow mode
=======================  ================  ================
Sample rate              20 MS/s           10 MS/s
FFT size                 64                64
Subcarrier spacing       312.5 kHz         156.25 kHz
FFT period               3.2 us            6.4 us
Long guard (16 samples)  0.8 us            1.6 us
Short guard (8 samples)  0.4 us            0.8 us
Symbol, long guard       4.0 us (80)       8.0 us (80)
Symbol, short guard      3.6 us (72)       7.2 us (72)
=======================  ================  ================

The short guard is used only on data symbols. Subcarriers k = -26 to 26 without 0 are used
(52 in all). Pilots sit at k = -21, -7, 7 and 21, which are pilot indices p = 0 to 3 in that
order. The data subcarrier index d = 0 to 47 runs over the remaining k in ascending order, so
k = -26 is d = 0 and k = 26 is d = 47. Subcarrier k sits in FFT bin k mod 64.

A symbol body is

.. math::

   x[n] = \frac{1}{\sqrt{52}} \sum_k X[k]\, e^{j 2 \pi k n / 64}, \qquad n = 0 \ldots 63

and the guard is the last GI samples of the body placed in front of it. One transmit antenna
then has unit average power. With N_tx antennas every antenna is scaled by 1/sqrt(N_tx).

Packet format
-------------

==================  ===========================  ===============================================
Field               Samples                      Content
==================  ===========================  ===============================================
Short training      160                          10 periods of 16 samples, no guard
Long training       160                          32-sample guard, then T1 and T2 (64 each)
Header              2 x 80                       BPSK rate 1/2, 48 bits, one stream, long guard
Stream training     N_LTF x 80                   N_LTF = 1, 2, 4, 4 for N_ss = 1 to 4
Data                N_SYM x 80 or N_SYM x 72     long or short guard
==================  ===========================  ===============================================

Short training sequence
~~~~~~~~~~~~~~~~~~~~~~~

The short training sequence is nonzero on 12 subcarriers. Each value below is multiplied by
sqrt(13/6), which gives unit power with the symbol normalization above.

====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====
k     S[k]   k     S[k]   k     S[k]   k     S[k]   k     S[k]   k     S[k]
====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====
-24   -1+j   -20   1+j    -16   1-j    -12   -1-j   -8    1-j    -4    1+j
4     1+j    8     1-j    12    1+j    16    1-j    20    1+j    24    -1+j
====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====

Because only every fourth subcarrier is used, the time signal repeats every 16 samples. One
period, antenna 0 and no cyclic shift, is given below to four decimals.

===  =======  =======  ===  =======  =======
n    Re       Im       n    Re       Im
===  =======  =======  ===  =======  =======
0    +1.2247  +0.4082  8    -0.4082  -1.2247
1    +0.4211  +0.0208  9    +0.7336  -1.1755
2    -0.6969  +0.6969  10   -0.1196  +0.1196
3    +0.1123  +0.9545  11   -1.2670  +0.2002
4    +0.8165  -0.8165  12   +0.0000  +0.0000
5    -0.9545  -0.1123  13   -0.2002  +1.2670
6    -0.6969  +0.6969  14   -0.1196  +0.1196
7    -0.0208  -0.4211  15   +1.1755  -0.7336
===  =======  =======  ===  =======  =======

Long training sequence
~~~~~~~~~~~~~~~~~~~~~~

L[k] for k = -26 to -1 and 1 to 26, in that order, comes from the bit string
``1101001011001000110101110010000001111111100111110111`` with bit 0 mapped to +1 and bit 1
to -1. T1 and T2 are both the body of L, and a 32-sample guard (the last 32 body samples)
precedes T1.

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
k      -26  -25  -24  -23  -22  -21  -20  -19  -18  -17  -16  -15  -14
L[k]   -1   -1   +1   -1   +1   +1   -1   +1   -1   -1   +1   +1   -1
k      -13  -12  -11  -10  -9   -8   -7   -6   -5   -4   -3   -2   -1
L[k]   +1   +1   +1   -1   -1   +1   -1   +1   -1   -1   -1   +1   +1
k      1    2    3    4    5    6    7    8    9    10   11   12   13
L[k]   -1   +1   +1   +1   +1   +1   +1   -1   -1   -1   -1   -1   -1
k      14   15   16   17   18   19   20   21   22   23   24   25   26
L[k]   -1   -1   +1   +1   -1   -1   -1   -1   -1   +1   -1   -1   -1
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

The first samples of the body are -1.1094, 0.7237-1.2185j, 0.7936+0.4786j and
0.2520+1.1075j, which is a quick check of an implementation's sign and normalization.

Cyclic shifts
~~~~~~~~~~~~~

Every transmit antenna and every stream gets a cyclic shift, applied to the 64-sample body (or
to the 16-periodic short training) before the guard is added. A shift of -4 means
x_a[n] = x[(n + 4) mod 64].

=================================================  ====  ====  ====  ====
Shift in samples                                   0     1     2     3
=================================================  ====  ====  ====  ====
Short and long training and header, per antenna    0     -4    -2    -6
Stream training and data (basic mode), per stream  0     -8    -4    -12
=================================================  ====  ====  ====  ====

Beamformed packets use no stream shift, because the precoder takes its place.

Spatial mapping
~~~~~~~~~~~~~~~

In basic mode N_tx = N_ss and stream s is sent on antenna s. In beamformed mode N_tx can be 1
to 4 with N_tx >= N_ss. Per subcarrier the precoder Q_k is the first N_ss columns of V_k from
the SVD H_k = U_k D_k V_k^H of the N_rx x N_tx channel, which the transmitter knows, and every
stream is scaled by 1/sqrt(N_ss). The precoder applies to every used subcarrier of the stream
training and data, pilots included. The short and long training and the header are sent from
all N_tx antennas with the per-antenna shifts above, each antenna scaled by 1/sqrt(N_tx).
Beamformed data can therefore arrive up to 6 dB above the preamble level.

Stream training cover
~~~~~~~~~~~~~~~~~~~~~

Stream s sends P[s][n] times L on training symbol n, with row s and column n of

.. math::

   P = \begin{bmatrix} 1 & 1 & 1 & 1 \\ 1 & -1 & 1 & -1 \\ 1 & 1 & -1 & -1 \\
   1 & -1 & -1 & 1 \end{bmatrix}

With one stream the top-left 1 x 1 block is used (one training symbol), with two streams the
top-left 2 x 2 block, and three streams use rows 0 to 2 of the full 4 x 4 cover over four
symbols. The first column is all +1, so every smaller cover is the corner of the larger one.
The receiver estimates column s of the channel as

.. math::

   H[:, s] = \frac{1}{N_{LTF}} \sum_n P[s][n]\, \frac{Y_n[k]}{L[k]}

Pilots
~~~~~~

The pilot of stream s at pilot index p on OFDM symbol n is c_n P[s][(p + n) mod 4]. The
symbol counter n is 0 and 1 on the two header symbols and continues 2, 3, ... on the data
symbols. Stream training symbols carry L on every used subcarrier and have no pilots. The
header uses s = 0.

The polarity is c_n = 1 - 2 b_(n mod 127), where b is the output of the scrambler below
started from the all-ones state, b_0 being its first output bit. The first 16 values are:

====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
n     0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15
c_n   +1  +1  +1  +1  -1  -1  -1  +1  -1  -1  -1  -1  +1  +1  -1  +1
====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

For example, on the first data symbol (n = 2) stream 1 sends +1, -1, +1, -1 on pilots 0 to 3
and stream 2 sends -1, -1, +1, +1.

Transmit bit processing
-----------------------

Payload, padding and stream parser
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload is LENGTH bytes (5 to 4,095), the last 4 of which are the CRC-32. Bits are sent
byte 0 first, LSB first. The number of data symbols and pad bits are

.. math::

   N_{SYM} = \left\lceil \frac{8 \cdot LENGTH + 6 N_{ss}}{N_{ss} N_{DBPS}} \right\rceil,
   \qquad
   N_{PAD} = N_{ss} (N_{SYM} N_{DBPS} - 6) - 8 \cdot LENGTH

N_PAD zero bits are appended and the whole sequence is scrambled. Scrambled bit i goes to
stream i mod N_ss, so each stream carries N_SYM N_DBPS - 6 bits and then its own 6 zero tail
bits, which are not scrambled.

Scrambler
~~~~~~~~~

The scrambler is the LFSR x^7 + x^4 + 1 with state bits x1 to x7. Each step computes
f = x7 XOR x4, shifts x7 <- x6, ..., x2 <- x1, sets x1 <- f and outputs f. The data bit out
is the data bit in XOR f. The initial state (x7 ... x1) is SEED[6:0] from the header, and a
SEED of 0 makes the header unsupported. Payload and pad bits are scrambled. Tail bits and the
header are not.

Convolutional code and puncturing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stream has its own K = 7 encoder with generators g0 = 133 and g1 = 171 (octal), which
starts in state 0 at the start of every packet and of the header. The output order per input
bit is A (from g0) then B (from g1). Puncturing runs per stream and restarts at the start of
the packet. N_DBPS is a multiple of the puncturing period, so the pattern also restarts on
every symbol.

======  ======================  ==================  ==============
Rate    Period (input bits)     Sent                Punctured
======  ======================  ==================  ==============
1/2     1                       A0 B0               none
2/3     2                       A0 B0 A1            B1
3/4     3                       A0 B0 A1 B2         B1 A2
======  ======================  ==================  ==============

Interleaver
~~~~~~~~~~~

Each stream s interleaves each symbol's N_CBPS coded bits on its own. With N_COL = 16,
N_ROW = 3 N_BPSC, N_ROT = 11, s' = max(N_BPSC / 2, 1) and the rotation index
J = 0, 2, 1, 3 for s = 0 to 3, coded bit k (k = 0 to N_CBPS - 1) goes to position r:

.. math::

   i &= N_{ROW} (k \;\mathrm{mod}\; N_{COL}) + \lfloor k / N_{COL} \rfloor \\
   j &= s' \lfloor i / s' \rfloor + (i + N_{CBPS} - \lfloor N_{COL} i / N_{CBPS} \rfloor)
        \;\mathrm{mod}\; s' \\
   r &= (j - J \cdot N_{ROT} \cdot N_{BPSC}) \;\mathrm{mod}\; N_{CBPS}

Positions d N_BPSC to d N_BPSC + N_BPSC - 1 feed data subcarrier d, first bit first. The
header uses s = 0 with N_BPSC = 1 (N_CBPS = 48). The rotation moves the bits of streams 1 to 3
to other subcarriers, so a deep fade does not hit the same coded bits on every stream. The
table gives r for k = 0 to 7 as a check.

========  ======  ==================================
N_BPSC    s       r for k = 0 to 7
========  ======  ==================================
1         0       0, 3, 6, 9, 12, 15, 18, 21
1         1       26, 29, 32, 35, 38, 41, 44, 47
1         2       37, 40, 43, 46, 1, 4, 7, 10
1         3       15, 18, 21, 24, 27, 30, 33, 36
2         0       0, 6, 12, 18, 24, 30, 36, 42
2         1       52, 58, 64, 70, 76, 82, 88, 94
4         0       0, 13, 24, 37, 48, 61, 72, 85
6         0       0, 20, 37, 54, 74, 91, 108, 128
========  ======  ==================================

Mapping
~~~~~~~

Mapping is Gray coded on bits b0, b1, ... of one subcarrier.

=========  ==================  =====================================================  ============
Mapping    Bits                Levels                                                 Scale
=========  ==================  =====================================================  ============
BPSK       I from b0           0: -1, 1: +1 (Q = 0)                                   1
QPSK       I b0, Q b1          as BPSK on each axis                                   1/sqrt(2)
16-QAM     I b0 b1, Q b2 b3    00: -3, 01: -1, 11: +1, 10: +3                         1/sqrt(10)
64-QAM     I b0-b2, Q b3-b5    000: -7, 001: -5, 011: -3, 010: -1, 110: +1,           1/sqrt(42)
                               111: +3, 101: +5, 100: +7
=========  ==================  =====================================================  ============

MCS table
~~~~~~~~~

All streams of a packet use the same MCS. The figures are per stream and symbol.

===  ==========  ======  ======  ======  ======  =======================================
MCS  Modulation  Rate    N_BPSC  N_CBPS  N_DBPS  Rate with 4 streams, long / short guard
===  ==========  ======  ======  ======  ======  =======================================
0    BPSK        1/2     1       48      24      24 / 26.7 Mbit/s
1    BPSK        3/4     1       48      36      36 / 40 Mbit/s
2    QPSK        1/2     2       96      48      48 / 53.3 Mbit/s
3    QPSK        3/4     2       96      72      72 / 80 Mbit/s
4    16-QAM      1/2     4       192     96      96 / 106.7 Mbit/s
5    16-QAM      3/4     4       192     144     144 / 160 Mbit/s
6    64-QAM      2/3     6       288     192     192 / 213.3 Mbit/s
7    64-QAM      3/4     6       288     216     216 / 240 Mbit/s
===  ==========  ======  ======  ======  ======  =======================================

MCS 8 and 9 are held for 256-QAM and 10 to 15 are reserved. All of them are unsupported.
The rates are for normal mode and halve in narrow mode.

Header
------

The header is 48 bits sent bit 0 first, not scrambled, coded at rate 1/2 and sent as BPSK on
two symbols with the long guard, on stream 0's interleaver.

=======  ===============================================
Bits     Field
=======  ===============================================
0-11     LENGTH, LSB first
12-15    MCS
16-17    N_ss - 1
18       short guard
19       beamformed
20       LDPC (held, must be 0)
21       STBC (held, must be 0)
22       40 MHz (held, must be 0)
23-29    SEED
30-33    reserved, sent as 0 and ignored
34-41    CRC-8, bit 7 first
42-47    tail, 0
=======  ===============================================

The CRC-8 covers bits 0 to 33. The register c starts at 0xFF. For each bit, fb = c[7] XOR
bit, c = (c << 1) AND 0xFF, and if fb is set c = c XOR 0x07. The value sent is c XOR 0xFF,
bit 7 first.

A header with a good CRC is unsupported when MCS > 7, when LDPC, STBC or 40 MHz is set, when
N_ss exceeds the build's streams or the enabled chains, when LENGTH < 5 or when SEED = 0.
LENGTH > 4,095 cannot occur.

Payload CRC-32
--------------

The payload ends in the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) over bytes 0 to LENGTH - 5. It is stored in bytes
LENGTH - 4 to LENGTH - 1, least significant byte first. For the 9 bytes ``123456789`` it is
0xCBF43926.

Receiver conventions
--------------------

Everywhere in the receiver (demapper, deinterleaver, decoder) a positive LLR means bit 1, and
a punctured position carries LLR 0. RTL LLRs are 5-bit two's complement saturated to -15 to
+15.

The Viterbi decoder has 64 states. A state holds the last 6 input bits with the newest in the
MSB, so the next state is (bit << 5) | (state >> 1). The branch metric of a branch with coded
bits (a, b) sums, over the two, +llr for a bit of 1 and -llr for a bit of 0, and the path
metric is maximized. When add-compare-select ties, the branch from the predecessor with the
lower state index wins. Tail-terminated blocks end in state 0. The reference model's decoder
offers full traceback and, for sliding-window decoders, a fixed traceback depth.

Transceiver model and levels
----------------------------

A waveform x (complex, per chain, 20 MS/s) is given in units of ADC full scale at gain index
64. The transceiver turns it into 12-bit codes for I and Q separately:

.. math::

   \text{code} = \min(\max(\mathrm{round}(2048\, x\, 10^{(g - 64)/20}), -2048), 2047)

where g is the applied gain index (0 to 127, 1 dB per step) and round goes to the nearest
integer with halves away from zero. A gain change takes 0.8 us, which
is 16 sample sets at 20 MS/s in both modes. When ``rf_gain`` changes to g_new, the ramp
starts from g_0, the gain applied to the last set before the change. The m-th set after the
change (m = 0 to 15) sees g_0 + (g_new - g_0)(m + 1)/16, so the 16th is settled, and later
sets see g_new. A change in the middle of a ramp starts a new ramp from where the old one
stood. The AGC ignores these 16 sets.

RSSI is given in signed 8-bit dB relative to full scale at gain 64. It is the mean squared
magnitude of x at the antenna, that is the measured power of the chain's codes divided by
2048^2 and referred back through the gain in use, rounded to the nearest dB and saturated to
-127 to +127. A chain that is absent or disabled reports 0x80 (-128).

Worked example
--------------

We follow one packet through the transmitter: LENGTH 20, MCS 2 (QPSK 1/2), one stream, long
guard, basic mode and SEED 0x5D. The payload is the 16 ASCII bytes ``Dover-RX example``
followed by its CRC-32.

Example header
~~~~~~~~~~~~~~

The header fields give bits 0 to 29 as 0x2E802014 (LENGTH 20, MCS 2, SEED 0x5D, everything else
0), which is also record word 2. The CRC-8 over bits 0 to 33 is 0x90. The 48 header bits, bit 0
first, are::

   001010000000 0100 00 0 0 0 0 0 1011101 0000 10010000 000000

Encoded at rate 1/2, the first header symbol carries the coded bits
``000011010010110111101100001101111100101100000011``, and after the interleaver (s = 0,
N_BPSC = 1) subcarriers d = 0 to 47 carry the bits
``011011010000111110001101000000110010100110011111`` (0 is -1 and 1 is +1 on BPSK). The
second symbol carries ``010100010010001110011101110110000000000010100010`` after
interleaving. The pilots of both header symbols are +1.

Example payload
~~~~~~~~~~~~~~~

The CRC-32 of the 16 bytes is 0xFAD7A8FF, so the 20 payload bytes are::

   44 6f 76 65 72 2d 52 58 20 65 78 61 6d 70 6c 65 ff a8 d7 fa

With N_DBPS = 48 we get N_SYM = ceil(166 / 48) = 4 and N_PAD = 4 x 48 - 6 - 160 = 26. The
stream carries 160 payload bits, 26 pad bits and 6 tail bits, 192 bits in all.

===============================  =======================
Sequence                         First 16 bits
===============================  =======================
Scrambler output from 0x5D       0110110000011001
Payload bits (0x44, 0x6F)        0010001011110110
Scrambled bits                   0100111011101111
Coded bits A0 B0 A1 B1 ...       0011011100101110
===============================  =======================

The first data symbol holds coded bits 0 to 95. After the interleaver (s = 0, N_BPSC = 2)
they are ``010010011100110100110111000111100111100100101110``
``001101000011111010010111101010101101111001010100``, which map to the subcarriers below.
Each value is to be divided by sqrt(2). The pilots of this symbol (n = 2) are +1.

==  ===  ==  =====  ==  ===  ==  =====  ==  ===  ==  =====
d   k    b   X[k]   d   k    b   X[k]   d   k    b   X[k]
==  ===  ==  =====  ==  ===  ==  =====  ==  ===  ==  =====
0   -26  01  -1+j   16  -9   01  -1+j   32  10   10  +1-j
1   -25  00  -1-j   17  -8   11  +1+j   33  11   01  -1+j
2   -24  10  +1-j   18  -6   10  +1-j   34  12   01  -1+j
3   -23  01  -1+j   19  -5   01  -1+j   35  13   11  +1+j
4   -22  11  +1+j   20  -4   00  -1-j   36  14   10  +1-j
5   -20  00  -1-j   21  -3   10  +1-j   37  15   10  +1-j
6   -19  11  +1+j   22  -2   11  +1+j   38  16   10  +1-j
7   -18  01  -1+j   23  -1   10  +1-j   39  17   10  +1-j
8   -17  00  -1-j   24  1    00  -1-j   40  18   11  +1+j
9   -16  11  +1+j   25  2    11  +1+j   41  19   01  -1+j
10  -15  01  -1+j   26  3    01  -1+j   42  20   11  +1+j
11  -14  11  +1+j   27  4    00  -1-j   43  22   10  +1-j
12  -13  00  -1-j   28  5    00  -1-j   44  23   01  -1+j
13  -12  01  -1+j   29  6    11  +1+j   45  24   01  -1+j
14  -11  11  +1+j   30  8    11  +1+j   46  25   01  -1+j
15  -10  10  +1-j   31  9    10  +1-j   47  26   00  -1-j
==  ===  ==  =====  ==  ===  ==  =====  ==  ===  ==  =====
