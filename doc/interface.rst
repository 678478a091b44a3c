Messina-FEC interface specification
===================================

Messina-FEC is a line-side FEC and framing block for a 400 Gb/s coherent DSP.
It runs on one clock, the DSP interface clock (450 MHz target), which also
clocks the APB port. It is built twice from one source tree:

* ``msn_fec_hd`` carries a hard-decision staircase code on a 1,280-bit line word
  at 400 Gb/s of client payload.
* ``msn_fec_sd`` carries a soft-decision product code on a line of 640
  three-bit samples at 200 Gb/s of client payload.

This document fixes everything that can be seen at the ports and registers.
A reference model and the tests are written from it alone. Numbers given here
are the specification's limits, and each one is given once.

Ports
-----

Both builds have the same port names. Widths differ only on the line side.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width (HD / SD)
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - DSP interface clock, also the APB clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset of the whole block
   * - ``i_tx_tdata``
     - in
     - 1024
     - client transmit word
   * - ``i_tx_tvalid``
     - in
     - 1
     - client transmit word valid
   * - ``o_tx_tready``
     - out
     - 1
     - the block takes the word in this cycle when ``i_tx_tvalid`` is high
   * - ``o_rx_tdata``
     - out
     - 1024
     - client receive word
   * - ``o_rx_tvalid``
     - out
     - 1
     - client receive word valid; there is no ready
   * - ``o_rx_tuser``
     - out
     - 1
     - the word comes from a block that was uncorrectable
   * - ``o_tx_line_data``
     - out
     - 1280 / 640
     - line transmit word
   * - ``o_tx_line_valid``
     - out
     - 1
     - ``o_tx_line_data`` holds the next line word
   * - ``i_tx_line_ready``
     - in
     - 1
     - the DSP takes a word in this cycle
   * - ``i_rx_line_data``
     - in
     - 1280 / 1920
     - line receive word (SD: 640 samples of 3 bits)
   * - ``i_rx_line_valid``
     - in
     - 1
     - ``i_rx_line_data`` holds a word
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB requester controls
   * - ``i_paddr``
     - in
     - 12
     - APB byte address
   * - ``i_pwdata``, ``i_pstrb``
     - in
     - 32, 4
     - APB write data and byte strobes
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1 each
     - APB completer response
   * - ``o_irq``
     - out
     - 1
     - level interrupt, the OR of the enabled interrupt status bits

Bit order
~~~~~~~~~

Bit 0 of a line word is first in time. On the HD line, bits 2k and 2k+1 are
the I and Q bits of symbol k. A line bit of 0 is the constellation value +1
and a bit of 1 is -1.

On the client side, ``tdata[0]`` is the first bit of a word. A client word is
carried whole in one payload slot (bit b of the word is bit b of the slot).

The SD receive word holds 640 samples. Sample k is
``i_rx_line_data[3k+2:3k]``, a sign-magnitude value: bit ``3k+2`` is the hard
decision (the transmitted bit when the sample is reliable) and bits ``3k+1:3k``
are the reliability, 0 least reliable and 3 most reliable. The SD transmit word
is 640 hard bits, bit 0 first.

Transmit line contract
~~~~~~~~~~~~~~~~~~~~~~

A line word moves when ``o_tx_line_valid`` and ``i_tx_line_ready`` are both
high. While ``o_tx_line_valid`` is high and ``i_tx_line_ready`` is low, the
word is held unchanged. Line words are back to back: the block never inserts
idle bits, so the frames follow each other bit for bit across the words that
move.

The first word after the transmit path leaves reset starts with bit 0 of a
frame. From the first word that moves, ``o_tx_line_valid`` must be high in
every cycle in which ``i_tx_line_ready`` is high. A cycle in which
``i_tx_line_ready`` is high and ``o_tx_line_valid`` is low is an underrun. It
is counted in ``CNT_TX_UNDERRUN`` and sets ``IRQ_STATUS.TX_UNDERRUN``. The
frame then continues with the next word that moves.

Receive line contract
~~~~~~~~~~~~~~~~~~~~~

A receive word is taken in every cycle in which ``i_rx_line_valid`` is high.
The received bits, taken in order across the valid words, form one bit stream.
There is no back pressure. The SD line delivers at most one frame start per
124 cycles. A frame start that follows the previous one by fewer than 124
cycles is an overrun: it is counted in ``CNT_SD_OVERRUN``, and that block is
passed on undecoded and marked uncorrectable.

Client streams
~~~~~~~~~~~~~~

The transmit stream is AXI4-Stream without ``tlast``, ``tkeep`` or ``tid``. A
word moves when ``i_tx_tvalid`` and ``o_tx_tready`` are high in the same cycle.
``o_tx_tready`` is low while the transmit path is in reset and when the ingress
FIFO, which holds 512 words, has fewer than 8 free entries. Client words leave on the line in the order
they were taken, with none lost or duplicated.

The receive stream has no ready. ``o_rx_tvalid`` marks a word in the cycle it
appears. Words appear in the order they were sent. ``o_rx_tuser`` is high on
every word of a block that was uncorrectable.

Resets
~~~~~~

``i_rst_n`` resets the whole block, including the registers and counters. One
cycle low resets the block. The block registers ``i_rst_n`` in front of each
unit, so its logic is reset from the cycle after ``i_rst_n`` is first low
through the first cycle after the release. A receive line word in that cycle
is ignored.

``o_tx_tready``, ``o_tx_line_valid``, ``o_rx_tvalid``, ``o_pready``,
``o_pslverr`` and ``o_irq`` are low while ``i_rst_n`` is low and in the first
cycle after the release. A client word or an APB access can complete from the
second cycle after the release, and an APB setup phase can lie in the first.
The other outputs carry no meaning in these cycles.

Besides ``i_rst_n`` there are two soft resets in ``CTRL``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - ``CTRL.TX_SRST``
     - Holds the transmit path in reset: the ingress FIFO is emptied,
       ``o_tx_tready`` and ``o_tx_line_valid`` are low, the builder, encoder
       and gearbox return to their reset state. A pending ``TX_COMMIT`` is
       applied at once. Registers, counters and the receive path keep running.
   * - ``CTRL.RX_SRST``
     - Holds the receive path in reset: the aligner returns to hunt, the
       window, decoder and egress FIFO are emptied, ``o_rx_tvalid`` is low and
       receive line words are ignored. A pending ``RX_COMMIT`` is applied at
       once. Registers, counters and the transmit path keep running.

A soft reset takes effect in the cycle after the write and lasts while the bit
is 1. ``o_tx_tready`` is low from the cycle after the write, and
``o_tx_line_valid`` from the second cycle after it, so one more line word can
move in the cycle after the write. Underrun counting starts again with the
first word after the release. After ``i_rst_n`` or ``CTRL.TX_SRST`` is
released, the transmitter starts a new chain: the first frame has multiframe
index 0 and the chain-start flag. ``o_tx_tready`` can be high in the first
cycle after the release of ``CTRL.TX_SRST``. The first word taken after either
release is carried like any other.
After ``CTRL.RX_SRST`` is released, the receiver hunts from the next valid line
word. The HD engine array, syndrome store and window follow ``CTRL.RX_SRST``
one cycle late from registers of their own, which is not seen at the ports,
because their outputs are masked in that cycle and the aligner sends no block
in the first cycle after a release.

Frame
-----

A frame is a 128-bit header followed by one code block. Frames follow each
other on the line with no gap. The frame length in bits is
``L = 128 + m*m`` for HD and ``L = 128 + 65536`` for SD.

.. list-table:: Frame timing at full line rate
   :header-rows: 1

   * - m
     - L (bits)
     - T (cycles per frame)
     - C_max
   * - 256
     - 65,664
     - 51.3
     - 49
   * - 320
     - 102,528
     - 80.1
     - 78
   * - 384
     - 147,584
     - 115.3
     - 113
   * - 448
     - 200,832
     - 156.9
     - 154
   * - 512
     - 262,272
     - 204.9
     - 202

Header
~~~~~~

The header is not scrambled and not covered by the block code.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Header bits
     - Content
   * - 0 to 63
     - alignment word, header bit h is bit h of ``64'h855E_AFFD_8042_8E3A``
   * - 64 to 108
     - field word F, header bit 64+k is ``F[k]``
   * - 109 to 126
     - 18 BCH parity bits of F
   * - 127
     - even parity over header bits 64 to 126

The field word F has 45 bits:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``mfi``
     - multiframe index, +1 modulo 256 from frame to frame
   * - 13:8
     - ``mode``
     - mode of this frame's block (encoding below)
   * - 14
     - ``chain_start``
     - this block's predecessor is the all-zero block
   * - 18:15
     - ``drain``
     - 0 in a normal frame, 8 down to 1 in drain frames
   * - 24:19
     - ``next_mode``
     - in a drain frame, the mode that follows the drain; otherwise equal
       to ``mode``
   * - 44:25
     - reserved
     - 0

A mode is 6 bits: bit 0 is the code (0 HD, 1 SD), bits 3:1 select m
(0 to 4 for m = 256, 320, 384, 448, 512) and bits 5:4 select t (0 to 2 for
t = 2, 3, 4). An SD mode is ``6'b000001``. Any other code with m or t select
out of range is invalid.

The header bits 64 to 127 form a codeword of the extended BCH(63,45) code over
GF(2^6) with primitive polynomial x^6 + x + 1, which corrects three errors and
detects four. Header bit 64+s for s = 0 to 62 is the coefficient of
x^(62-s), so ``F[0]`` is the highest-degree coefficient. The code is
systematic, and the parity bits are the remainder of ``F(x) * x^18`` divided by
the generator ``g(x) = 0x782CF`` (bit i of the hexadecimal value is the
coefficient of x^i), the product of the minimal polynomials of alpha,
alpha^3 and alpha^5. A header decodes when at most three of its 64 bits (bit 127 included) are in
error, and fails to decode with four. A header that does not decode is a
header error.

HD block
~~~~~~~~

An HD block is m x m bits, transmitted row by row, each row from column 0 to
column m-1. Block bit (r, c) is frame bit ``128 + r*m + c``. Each row holds
``m - p`` information bits in columns 0 to m-p-1 followed by p = 10t + 1
parity bits.

Component j of block i is the sequence of 2m bits ``c_0 .. c_(2m-1)``:
column j of block i-1 read from row 0 to row m-1, then row j of block i read
from column 0 to column m-1. The first ``2m - 1`` bits form a codeword of a
BCH code over GF(2^10) with primitive polynomial x^10 + x^3 + 1. Bit ``c_s``
is the coefficient of x^(2m-2-s). The last bit ``c_(2m-1)`` is the even
parity over the other 2m - 1 bits. The BCH code is shortened from length 1023
and has designed distance 2t + 1. Its generator is the product of the minimal
polynomials of alpha, alpha^3, up to alpha^(2t-1):

.. list-table::
   :header-rows: 1

   * - t
     - Generator (bit i is the coefficient of x^i)
     - Degree
   * - 2
     - ``0x10_1877``
     - 20
   * - 3
     - ``0x50A9_1113``
     - 30
   * - 4
     - ``0x182_EBE9_1E9B``
     - 40

The encoder is systematic. Row j of block i carries in columns m-1-10t to m-2
the remainder of the information part (all of column j of block i-1 and
columns 0 to m-2-10t of row j) divided by the generator, highest degree in the
lowest column, and in column m-1 the even parity over the whole component.

The syndrome of a component is ``S_k = sum_s c_s * alpha^(k*(2m-2-s))`` for
k = 1, 3, 5, 7, with the sum over s = 0 to 2m-2, together with the parity
``P = c_0 + ... + c_(2m-1)``. Every encoded component has zero syndrome for
k = 1 to 2t-1 and zero parity. A bit at exponent ``e = 2m-2-s`` lies in the
column half when ``e >= m-1`` and in the row half when ``e <= m-2``. An
error location with ``e > 2m-2`` lies outside the shortened code.

The first block after reset or a mode change has the chain-start flag, and its
predecessor is the all-zero block. It is never transmitted.

Overhead rate and payload capacity per mode:

.. list-table::
   :header-rows: 1

   * - m
     - S (t = 2 / 3 / 4)
     - Stuff bits (t = 2 / 3 / 4)
     - Overhead p/(m-p), t = 2 to 4
   * - 256
     - 58 / 56 / 53
     - 512 / 0 / 512
     - 8.9% to 19.1%
   * - 320
     - 93 / 90 / 86
     - 192 / 64 / 960
     - 7.0% to 14.7%
   * - 384
     - 135 / 132 / 128
     - 896 / 128 / 384
     - 5.8% to 12.0%
   * - 448
     - 186 / 182 / 177
     - 576 / 192 / 832
     - 4.9% to 10.1%
   * - 512
     - 245 / 240 / 235
     - 256 / 256 / 256
     - 4.3% to 8.7%

SD block
~~~~~~~~

An SD block is 256 x 256 bits, sent row by row like an HD block, with no link
to the previous block. Rows 0 to 238 hold 239 information bits in columns 0 to
238 and 17 parity bits in columns 239 to 255. Rows 239 to 255 are column
parity. Every row and every column is a codeword of the extended BCH(256,239)
code: the first 255 bits, bit s the coefficient of x^(254-s), form a codeword
of the BCH(255,239) code over GF(2^8) with primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 and generator ``0x1_6F63``, and bit 255 is the even
parity over the other 255. The 17 x 17 corner is the same whether computed
from rows or columns. An SD block carries S = 55 payload slots and 545 stuff
bits.

SD encoder
~~~~~~~~~~

The SD encoder (``msn_sd_encoder``) sits between the frame builder and the
transmit gearbox. It has the ports and handshake of the HD encoder, and a beat
moves when its valid and ready are high in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_rst_n``, ``i_srst``
     - in
     - 1 each
     - block reset (active low) and transmit soft reset (active high)
   * - ``i_beat_valid``, ``o_beat_ready``
     - in, out
     - 1 each
     - handshake of the beats from the builder
   * - ``i_beat_data``
     - in
     - 2048
     - header or eight block rows
   * - ``i_beat``
     - in
     - 18
     - sideband: ``header``, ``last``, ``chain_start``, ``mode``, ``row``
   * - ``o_coded_valid``, ``i_coded_ready``
     - out, in
     - 1 each
     - handshake of the coded beats to the gearbox
   * - ``o_coded_data``, ``o_coded_beat``
     - out
     - 2048, 18
     - coded beat and its sideband

A frame is one header beat followed by 32 block beats. The header beat holds
the 128 header bits in bits 0 to 127. Block beat b holds rows 8b to 8b+7 and
has ``row`` = 8b. Row 8b+k sits in beat bits 256k to 256k+255, with column c at
bit 256k+c. ``last`` is set on the beat of row 248 and on no other, and every
block beat carries the SD mode. This is the HD beat at m = 256, so the builder
and the gearbox use their m = 256 beat length for SD.

We use eight rows per beat for that reason, and the rate leaves ample margin.
The gearbox takes at most one beat per cycle, and an SD frame of 65,664 bits
fills 102.6 words of the 640-bit line. Eight rows give 33 beats per frame, so
at full line rate the encoder is busy in about a third of the cycles. Four rows
(65 beats) would also fit, and two rows (129 beats) would not.

The encoder reads only the information bits, columns 0 to 238 of rows 0 to 238.
The other positions of a block beat can hold any value and the builder leaves
them at 0. The coded beats are formed as follows:

* Rows 0 to 238 keep their information bits and carry their 17 row parity bits
  in columns 239 to 255.
* The column parity rows 239 to 255 fill the rows of the last three beats that
  hold no information. Row 239 is the last row of beat 29, which also carries
  rows 232 to 238, and beats 30 and 31 carry rows 240 to 255.
* Header beats and the sideband of every beat pass unchanged.

Each beat taken leaves as one coded beat, in order, five cycles later when the
output is not stalled. The frame builder and the encoder each send their beats
through a two-entry register slice, so no ready passes combinationally from
one transmit unit into the next. The encoder never stops its input on its own,
because the column parity rows travel in beats that the builder sends anyway.
``o_beat_ready`` is low only while both entries of its slice are full, and
then the whole pipeline waits. It falls in the cycle after a beat enters the
slice behind one that the gearbox does not take, and rises in the cycle after
the gearbox takes one. With ``i_coded_ready`` high the encoder takes a beat in
every cycle.

While ``i_rst_n`` is low or ``i_srst`` is high, ``o_beat_ready`` is low, and
``o_coded_valid`` is low from the next cycle. The beats inside are dropped, so
a block cut by the reset never leaves. After the release the input starts
again with a header beat and the beat of row 0, and the beat offered in the
first cycle is taken. A block beat whose ``row`` is not the next in its block,
a header inside a block and a misplaced ``last`` are errors of the sender,
caught by the encoder's assertions.

SD decoder
~~~~~~~~~~

The SD decoder corrects each block by six half-iterations of Chase-Pyndiah
decoding, in the order columns, rows, columns, rows, columns, rows. A
half-iteration decodes the 256 lines of one direction (a line is a row or a
column) and gives every bit an extrinsic value, which the next half-iteration
adds to the channel sample. The lines of a half-iteration depend only on the
values of the half-iteration before, so the order in which they are decoded is
free. The block output is the hard decision of the last row half-iteration.
The fixed-point rules below define every output bit and counter. The
reference model (``dv/model/msn_sd_decoder_model.py``) follows them, and the
RTL must agree with it bit for bit.

Position i of a line is the column index in a row and the row index in a
column, so a line is a word of the extended BCH(256,239) code as given under
SD block. Block bit (r, c) is received as sample ``128 + 256*r + c`` of its
frame.

Soft values
^^^^^^^^^^^

A sample with hard decision h and reliability q gives the channel value
``C = 2q + 1`` when h = 0 and ``C = -(2q + 1)`` when h = 1, so positive
values stand for bit 0. The values below are integers, held in two's
complement in the widths given.

.. list-table::
   :header-rows: 1
   :widths: 18 12 18 52

   * - Value
     - Bits
     - Range
     - Meaning
   * - C
     - 4
     - odd, -7 to 7
     - channel value of a sample
   * - R
     - 5
     - -15 to 15
     - soft input of a half-iteration
   * - W
     - 5
     - -15 to 15
     - extrinsic value written by a half-iteration
   * - M
     - 7
     - 0 to 105
     - candidate metric, at most 7 positions of 15

The soft input of half-iteration h at a bit is

``R = sat(C + scale(W, a_h))``, with
``scale(W, a) = sign(W) * floor((a * |W| + 8) / 16)``,

where W is the extrinsic value that half-iteration h-1 wrote for the same bit
(0 in the first half-iteration) and sat limits to -15 and 15. The product is
rounded half away from zero, so the scaling treats both bit values alike. The
hard decision of a bit is ``y = 1`` when R < 0 and 0 otherwise, and its
reliability is ``|R|``. R = 0 is therefore a 0 of reliability 0.

.. list-table:: Half-iteration constants
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Half-iteration h
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - Lines
     - columns
     - rows
     - columns
     - rows
     - columns
     - rows
   * - a_h (sixteenths)
     - 0
     - 4
     - 6
     - 8
     - 10
     - 12
   * - beta_h
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7

Both factors rise over the iterations, in the manner of Pyndiah's alpha and
beta: the extrinsic weight grows as the decisions of the other direction
become more reliable. a_1 = 0 makes the first half-iteration use the channel
values alone.

Test patterns and algebraic decode
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The four least reliable positions p_0 to p_3 of a line are the four positions
with the smallest ``|R|``, with the lower position first among equal
reliabilities, and p_0 is the least reliable. The parity position 255 takes
part like any other. Test pattern j, for j = 0 to 15, is the hard-decision
word y with position p_k inverted for every bit k that is set in j. Pattern 0
is y itself.

The algebraic decode of a test word succeeds when a codeword of the extended
code lies within Hamming distance 2 of it, and that codeword becomes the
candidate of pattern j. Otherwise the decode fails. The extended code has
distance 6, so there is never more than one such codeword. The closed form
below gives exactly this outcome.
S1 and S3 are the syndromes of positions 0 to 254, position i contributing
``alpha^(254-i)`` and ``alpha^(3*(254-i))``, and P is the parity of all 256
bits.

* S1 = 0 and S3 = 0: no error in positions 0 to 254 (nu = 0).
* S1 != 0 and S3 = S1^3: one error with locator X_1 = S1 (nu = 1).
* S1 != 0 and S3 != S1^3: two errors with locators ``X_1 = S1*z`` and
  ``X_2 = S1*(z+1)``, where z solves ``z^2 + z = (S3 + S1^3) / S1^3``
  (nu = 2). The decode fails when that equation has no solution in GF(2^8).
* S1 = 0 and S3 != 0: the decode fails.

A locator ``alpha^k`` inverts position 254 - k. When ``P XOR (nu mod 2) = 1``
the parity position 255 is inverted as well, and the decode fails when this
makes more than two inversions. The syndromes of the 16 test words follow from
those of y by adding the contributions of the inverted positions.

Decision and extrinsic values
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The metric M of a candidate is the sum of ``|R|`` over the positions where the
candidate differs from y. The decision D is the candidate with the smallest
metric M_D, and among equal metrics the one of the lowest pattern j. Several
patterns can give the same candidate, which changes nothing.

The competitor of position i is the candidate with the smallest metric M_C
among the candidates whose bit i differs from D. With d = +1 where D has a 0
and d = -1 where it has a 1, the extrinsic value of position i is

* ``W = sat(d * (M_C - M_D) - R)`` when position i has a competitor, with sat
  limiting to -15 and 15;
* ``W = beta_h * d`` when it has none.

Only positions where some candidate differs from D can have a competitor:
the four test positions and the inversions of the 16 decodes.

When no test pattern of a line decodes, D is y and W is 0 at every position
of the line. W is stored for the next half-iteration, and the sixth
half-iteration writes only D.

Block result
^^^^^^^^^^^^

The output bit (r, c) is bit c of the decision D for row r in the sixth
half-iteration. A block is uncorrectable when any of its 256 rows or 256
columns of output bits has a nonzero S1, S3 or P, and it is output all the
same. A corrected one is a bit whose sample has h = 1 and whose output is 0,
and a corrected zero has h = 0 and an output of 1. Both count over information
and parity bits in ``CNT_CORR_ONES`` and ``CNT_CORR_ZEROS``, for uncorrectable
blocks as well. A block passed on undecoded after an overrun outputs its hard
decisions, so it counts no corrections.

Channel model
^^^^^^^^^^^^^

The testbench DSP model sends every bit as BPSK (bit 0 is +1, bit 1 is -1)
over additive white Gaussian noise, one sample per bit. Eb/N0 is per
information bit of the product code, so in decibels
``Es/N0 = Eb/N0 + 10*log10((239/256)^2)``, and the noise has variance
``1 / (2 * Es/N0)`` per sample with Es/N0 as a ratio. A received value v has
h = 1 when v < 0 and the reliability ``q = min(3, floor(|v| / 0.25))``, so the
magnitude thresholds are 0.25, 0.5 and 0.75. Near the decoding threshold these
steps give the four levels log-likelihood ratios close to 1 : 3 : 5 : 7, the
ratios of the channel values. The channel is ``dv/model/msn_sd_channel.py``.

Schedule, output and latency
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The decoder receives a block as 32 beats of eight rows, in the beat format of
the SD encoder, and passes it to the egress as 32 beats of hard decisions in
the same row order. Let f(n) be the cycle in which ``i_frame_start`` flags the
start of frame n at the decoder. Block n is the block that follows that frame
start. In the SD build the frame start is the aligner's, flagged with the
aligned word that holds the first sample of the frame, 5 cycles after the
line word that holds it.

The decoder keeps time in periods. Period n starts with a tick in cycle

``t(n) = max(f(n+1) + D_T, t(n-1) + P(n-1))`` with D_T = 24,

so a tick follows the next frame start by D_T cycles. The spacing P(n-1) is
80 cycles when block n-1 is passed on undecoded after an overrun (see the
special cases below) and 112 cycles otherwise, also when block n-1 is
missing. The beats of block n follow the line: the first comes no earlier
than cycle f(n) + 9, the last no earlier than f(n) + 64, and the last must
have arrived by cycle t(n). A period issues six slots of 16 cycles, one band
of 16 lines per cycle, in cycles t(n) + 1 to t(n) + 96:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Slot
     - Cycles after t(n)
     - Block
     - Half-iteration
   * - 0
     - 1 to 16
     - n-1
     - 4 (rows)
   * - 1
     - 17 to 32
     - n
     - 1 (columns)
   * - 2
     - 33 to 48
     - n-1
     - 5 (columns)
   * - 3
     - 49 to 64
     - n
     - 2 (rows)
   * - 4
     - 65 to 80
     - n-1
     - 6 (rows)
   * - 5
     - 81 to 96
     - n
     - 3 (columns)

Half-iterations are numbered 1 to 6 as in the table of half-iteration
constants. A slot whose block is missing or passed on undecoded runs no
half-iteration. Slot 0 of period n runs only after the extrinsic values of
slot 5 of period n-1 are written, which the 112-cycle spacing ensures.

The first beat of block n leaves in cycle

``max(f(n) + 416, t(n+1) + 105)``

and the 32 beats follow in consecutive cycles. On a line whose frame starts
follow each other by S cycles, with S constant or varying between 124 and 143,
the first term is the larger one, so the output starts exactly 416 cycles
after the block's frame start for every error pattern and every frame. At the
200 Gb/s pace (126.7 cycles per frame on average) and at 124 cycles this holds.
With S of 144 or more the second term takes over and the latency becomes
2S + 129 cycles, which is again fixed for a constant S. On an irregular line the
latency is 416 cycles whenever ``f(n+2) - f(n) + t(n+1) - (f(n+2) + D_T)``, the
frame spacing plus the hold-back of the tick, is at most 287. The rule holds
for passed blocks as well. The latency seen at the client adds the aligner
ahead of the decoder and the egress after it.

Each beat carries the sideband of the block's first beat (``mode``, ``mfi``,
``linked``, ``chain_start``), its own ``first``, ``last`` and ``row``, and the
block's ``uncorrectable`` flag on every beat. ``o_beat_hdr_err`` and
``o_beat_stamp`` are those of the block's first beat. ``o_corr_ones`` and
``o_corr_zeros`` give the corrected ones and zeros of each beat in the cycle of
the beat, and ``o_uncorrectable`` pulses with the last beat of an
uncorrectable block. A block whose header did not decode is decoded like any
other.

Special cases:

* Overrun. A frame start that follows the previous one by fewer than 124
  cycles is an overrun. The first frame start after a reset is never one. An
  overrun raises ``o_overrun`` in its cycle, which ``CNT_SD_OVERRUN`` counts,
  and its block is passed on undecoded. A passed block goes through the
  buffers and periods like any other block and leaves at the time given
  above, but it runs no half-iteration. Its output holds the hard decisions
  h, it is uncorrectable (so ``o_rx_tuser`` is high on its client words) and
  it counts no corrections. Whether a block is decoded
  depends only on the spacing of its own frame start. In a burst at full line
  rate the first block is decoded and every later one is passed, and from the
  first frame start that comes 124 cycles or more after the one before, the
  blocks are decoded again.
* Sustained overrun. A frame of 65,664 samples fills 102.6 line words, so
  frame starts are at least 102 cycles apart. Only a decoded block holds the
  next tick back, by at most 10 cycles for each frame start that follows the
  one before by fewer than 112 cycles, and the 80-cycle spacing after a passed
  block does not hold a tick back at this rate. A tick therefore comes at most
  20 cycles after ``f(n+1) + D_T``, and the first term of the output rule
  absorbs this. Every block, decoded or passed, leaves exactly 416 cycles
  after its frame start, in a burst of any length and after it, and its 32
  beats end at least 70 cycles before the next block starts to leave. Every
  block finds a free buffer at its first beat and completes after the tick of
  the block before it, so every block that arrives leaves once, in order.
* Loss. A loss (``i_loss``, or ``i_sync`` falling) drops the block still being
  received. Ticks go on as a flywheel, every ``max(112, f(L) - f(L-1))``
  cycles after the last tick, so the blocks received before the loss are
  decoded and leave at their normal time. Here f(L) and f(L-1) are the frame
  starts of the two frames before the frame at which the loss is declared, or
  of that frame and the one before it when its alignment word ends in the line
  word after the one holding its first sample. Every flywheel tick that finds
  no complete block raises ``o_lof_frame``, from the first block after a reset
  on. The next frame start ends the flywheel, and a flywheel tick in the cycle
  of that frame start still happens and counts. If no block is left in the
  decoder at that point, the period timer starts afresh and the new blocks
  have the normal latency. Otherwise the spacing rule applies to the next
  tick.
* Mode change. The SD build has a single mode, so the decoder never sees a
  mode change. It does not read ``mode`` and passes it on with the block.
  Drain frames, if a far end sends them, are blocks like any other.
* Reset. While ``i_rst_n`` is low or ``i_srst`` is high, every block in the
  decoder is dropped and ``o_beat_valid`` is low from the next cycle. A beat
  in the first cycle after the release is taken, and the first block after
  the release leaves at the normal time.
* A block whose beats stop before its last beat is dropped when the next
  first beat arrives.

Information bits
~~~~~~~~~~~~~~~~

The information bits of a block are numbered n = 0, 1, ... in row order: the
information bit in row r and column c is number ``n = r*k + c`` where k is the
number of information bits per row (m - p for HD, 239 for SD). They are laid
out as follows, before scrambling:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Information bits
     - Content
   * - 0 to 255
     - overhead
   * - 256 + 1024j to 256 + 1024j + 1023
     - payload slot j, j = 0 to S-1
   * - 256 + 1024S to the end
     - stuff, all 0

A frame with payload count C carries client data in slot j when
``floor((j+1)*C/S) > floor(j*C/S)``. The C data slots carry the next C client
words in order. A slot without data is 1024 stuff bits of 0.

Overhead
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``count``
     - payload count C of this frame
   * - 15:8
     - ``count_copy1``
     - copy of C
   * - 23:16
     - ``count_copy2``
     - copy of C
   * - 24
     - ``remote_defect``
     - the local receiver is not in sync
   * - 25
     - ``remote_uncorrectable``
     - the local receiver output an uncorrectable block since the last frame
   * - 31:26
     - reserved
     - 0
   * - 39:32
     - ``bip8``
     - BIP-8 over the previous frame's payload slots
   * - 47:40
     - ``config_echo``
     - bits 5:0 the mode of this frame, bit 6 PRBS generation on, bit 7 zero
   * - 79:48
     - ``user``
     - ``TX_OH_USER`` as applied to this frame
   * - 255:80
     - reserved
     - 0

The receiver takes each bit of the payload count as the majority of its three
copies. A count above C_max of the block's mode is taken as 0. Bit i of
``bip8`` is the even parity of all payload slot bits (data and stuff, before
scrambling) of the previous frame whose index inside the slot area is i modulo
8. It is 0 in the first frame after a reset. The receiver compares it with its
own BIP-8 of the previous frame and counts the differing bits in
``CNT_BIP_ERR``. The comparison is skipped when this frame or the previous
one had a header error, after a loss and across a drain.

Scrambler
~~~~~~~~~

All information bits of a block, overhead included, are scrambled by adding
the sequence ``z_n`` to bit n. The sequence restarts at every block:
``z_0 .. z_22`` are 1 and ``z_n = z_(n-23) XOR z_(n-18)`` for n >= 23
(polynomial x^23 + x^18 + 1). Parity bits are computed over the scrambled
information bits and are not scrambled themselves.

Payload count
~~~~~~~~~~~~~

At the start of each frame, the transmitter takes
``C = min(level, S, C_max)``, where level is the number of words in the
ingress FIFO at that moment and ``C_max = floor(T) - 2``. C_max keeps the
receive side within one word per cycle. A drain frame has C = 0. With PRBS
generation on, C = C_max, and the ingress FIFO is not read. The SD build has
``C_max = 55``.

PRBS31 payload
~~~~~~~~~~~~~~

With ``TX_CFG.PRBS_EN`` applied, each data slot carries the next 1024 bits of
the sequence ``q_n = q_(n-31) XOR q_(n-28)`` (polynomial x^31 + x^28 + 1),
``q_0 .. q_30`` all 1 after the transmit path leaves reset. Bit b of the k-th
PRBS word is ``q_(1024k + b)``. The sequence runs on across frames and is
not restarted by a mode change.

With ``RX_CFG.PRBS_CHK_EN`` applied, the receive checker takes every word of
the client stream (every cycle with ``o_rx_tvalid`` high, whatever
``o_rx_tuser`` is). The client still receives the words. The checker needs no
frame or word position, because it locks from the payload itself, and it
works the same way in both builds. It runs as follows:

* The first word taken after ``i_rst_n``, after ``CTRL.RX_SRST``, after the
  active ``PRBS_CHK_EN`` changes to 1, or after a reload is the load word. It
  is not checked, and its bits 993 to 1023 become the checker state (31
  consecutive bits of the sequence).
* Every later word is predicted from the state by the recurrence, bit 0
  first. The predicted bits, not the received ones, are fed back, so one bit
  error on the line counts once. Each bit in which the received word differs
  from the prediction adds one to ``CNT_PRBS_ERR``. The mismatches of one word
  (0 to 1024) are added in one cycle, and a word with mismatches sets
  ``IRQ_STATUS.PRBS_ERROR``.
* A checked word without mismatches sets ``STATUS.PRBS_LOCK``. A word with
  mismatches leaves it as it is, unless it is the 64th consecutive checked
  word with mismatches. That word is still counted, and then the checker
  clears ``PRBS_LOCK`` and takes the next word as a new load word. If
  ``PRBS_LOCK`` was set, the reload also sets ``IRQ_STATUS.PRBS_LOSS``.

The state advances by one word per word taken, so gaps between client words
do not matter. A stream that does not continue the sequence, such as a load
word with an error in its last 31 bits or a stream that lost words, counts
about half of its bits as errors until the reload. Errors in bits 0 to 992 of
a load word are not counted.

Clearing ``PRBS_CHK_EN`` or setting ``CTRL.RX_SRST`` stops the checker from
taking words. Words it has already taken are still checked and counted, and
then it returns to loading with ``PRBS_LOCK`` clear and without
``PRBS_LOSS``. ``i_rst_n`` discards the words still in the checker. A
word's mismatches reach the counter input five cycles after the word is on
the client port, and ``PRBS_LOCK`` follows the word three cycles after it.

Mode change
~~~~~~~~~~~

A transmit commit that changes the mode while the transmitter runs starts a
drain at the next frame boundary. Eight drain frames in the old mode follow,
with ``drain`` counting down from 8 to 1, ``next_mode`` set to the new mode
and C = 0. The next frame is the first of the new mode and has
``chain_start``. The multiframe index runs on through the change. During the
drain ``o_tx_tready`` falls when the ingress FIFO fills, so the client is held
for at most 8 T of the old mode. The first frame after the transmit path
leaves reset is sent in the active mode without a drain, also when a set that
changes the mode is applied at its boundary.

``PRBS_EN`` and ``TX_OH_USER`` of a committed set take effect in the first
frame that starts after the set is applied, drain frames included. Only the
mode waits for the drain.

A transmit commit made while a drain runs stays pending until the first frame
of the new mode has been sent. It then applies at the next frame boundary and
starts another drain if it changes the mode again. ``STATUS.TX_COMMIT_PENDING``
shows the pending commit.

The receiver takes the new mode when two drain headers it decoded agree on
``next_mode`` and on counting down (their ``drain`` values differ by their
distance in frames). It switches at the frame after the one with drain 1,
discards the drain blocks still in its window and starts the new chain in an
empty window. A decoded header whose ``mode`` differs from the receiver's mode
outside such a switch, is invalid, is an SD mode in the HD build, or has an m
that differs from the frame length in use, is a header error, and the frame
is handled as one whose header did not decode. After a loss the receive mode
is unknown until a header decodes.

Header errors can hide the countdown. One lost drain header changes nothing,
because two of the others still agree. When fewer than two drain headers
decode and m changes, the next alignment word is not where the old length puts
it, so the aligner loses sync and the mode comes from the first header after
the relock. When m stays the same the alignment holds, and the receiver takes
the new mode by one of two rules:

* When exactly one drain header decoded, the frame after its drain 1 is the
  first of the new mode if its own header decodes with that ``next_mode``,
  with ``chain_start`` and with the predicted index. The switch is then the
  same as a normal one.
* Otherwise the receiver waits for two decoded headers of adjacent frames
  (indices one apart, no loss between) that carry the same valid HD mode with
  the m in use, other than the receive mode. The second of them is the first
  frame of the new mode. Its index and ``chain_start`` come from its own
  header, it never pairs with the frame before it, and it counts neither as a
  header error nor in ``CNT_LOM``.

Both rules set ``IRQ_STATUS.RX_MODE_CHANGE`` and ``STATUS.RX_MODE`` as a normal
switch does. The deframer gives the first frame of the new mode its new mode on
every beat, as in a normal switch, and the decoder treats the blocks of the old
mode still in its window as drain blocks: they are discarded without output.
The frames from the end of the countdown up to that frame count as header
errors and carry the predicted mode, index and chain, so a new-mode block that
has left the window before the switch is output as a block of the old mode. It
is marked uncorrectable, as every block with a header error is (HD decoder,
Output, latency and loss). The block output before the first of them is marked
as well, because it pairs with a block of the new mode.

The second rule also recovers from a far-end restart into another t at the
same m. The first frame after the restart carries ``chain_start``. When its
header decodes, it is a header error (its mode is not the receive mode), and
so is a first header that does not decode. In both cases the frame keeps the
predicted chain and pairs with the last frame before the restart, whose block
is then marked uncorrectable if it is output before the switch.

Receive alignment
-----------------

The aligner searches the bit stream for the alignment word at every bit
offset of each valid word, including words that straddle two line words. It
tests two derotations of each HD symbol:

* 0 degrees: the bits as received.
* 90 degrees: symbol k becomes ``(I, Q) = (Q_rx, NOT I_rx)``.

A match of the alignment word in the first stream is a 0-degree rotation and a
match of its inverse is 180 degrees. A match of the word in the second stream
is 90 degrees and of its inverse is 270 degrees. Once in sync, every received
symbol is derotated by the found rotation before decoding. The channel rotates
a symbol by 90 degrees as ``(I, Q) -> (NOT Q, I)``. The SD aligner works on the
sign bits, with inversion only, and derotates a sample by inverting its sign.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - hunt
     - Each candidate word of 64 bits is split into four 16-bit parts. A
       candidate matches when at least two parts equal those of the alignment
       word (or its inverse) exactly. The earliest match in the stream is
       taken, and at one position the order is 0, 90, 180, 270 degrees. The
       aligner moves to presync with that position and rotation.
   * - presync
     - The full alignment word is checked at the five distances
       ``128 + m*m`` (m = 256 to 512) from the hunt position, under the same
       rotation. The first one, in stream order, with at most ``RX_CFG.TOL``
       bit errors sets the frame length, and the aligner enters sync. If none
       matches it returns to hunt after the last distance.
   * - sync
     - The alignment word is checked once per frame at the expected position.
       A word with more than ``RX_CFG.TOL`` bit errors is bad. After five
       consecutive bad words the aligner declares loss of frame and returns to
       hunt. Frames keep their expected positions while fewer than five bad
       words have been seen.

Lock takes at most two frame periods plus the pipeline from the first complete
alignment word. Loss is declared on the fifth consecutive bad word, never on
the fourth. A loss counts in ``CNT_LOF`` and sets ``IRQ_STATUS.LOF``. Entering
sync sets ``IRQ_STATUS.SYNC``.

After a failed presync or a loss, hunt resumes with the next valid word and
takes only alignment words that start in that word or later. Positions
already passed are not searched again, so an alignment word that starts in
the word of the failed check or the loss is not taken, even when it lies
after the checked position.

The lock frame is the first frame of the aligned stream. It is the frame whose
alignment word completed presync when that word starts in the line word that
completes it. When the word starts in the previous line word, that frame has
already passed and the frame after it is the lock frame. The frame mode is
taken from the first header that decodes from the lock frame on, and blocks
are delivered from the frame of that header on. The frames before it count as
header errors and deliver no block. After that the mode changes only through a
drain.

A change of frame length takes effect at the first frame start after the
receiver has taken the new mode, which is the start of the frame after
drain 1. That frame has the new length, so the next alignment word is
expected at the new distance from its start. Frames that started earlier keep
the old length.

The aligner follows ``CTRL.RX_SRST`` one cycle late. Line words are ignored
while the bit is 1, and hunt starts with the first valid word after the
release, taking only alignment words that start in it or later. A loss that
the aligner reached by the cycle of the write that sets the bit still counts
in ``CNT_LOF`` and sets ``IRQ_STATUS.LOF``, and a sync gain still sets
``IRQ_STATUS.SYNC``, although they arrive in the first cycle of the reset.
``STATUS.RX_STATE`` and ``STATUS.RX_ROTATION`` read 0 from the second cycle
after that write.

A frame whose header does not decode while the alignment holds keeps its
place in the chain. Its multiframe index, mode and chain are predicted from
the previous frame (index + 1, same mode and chain, or the next step of a
drain). A chain is broken only by a decoded header that contradicts the
prediction and is confirmed by the next decoded header. Each header error is
counted in ``CNT_HDR_ERR`` and sets ``IRQ_STATUS.HDR_ERROR``. A decoded header
whose index is not the predicted one counts in ``CNT_LOM`` and sets
``IRQ_STATUS.LOM``. The contradicting header keeps the predicted index, but
its ``chain_start`` applies to its own block, which then pairs with the
all-zero predecessor whether or not the jump is confirmed. The next decoded
header confirms the jump when its index follows the contradicting one. It differs from the prediction too, so a confirmed jump
counts twice, and its block starts a new pairing.

A header is decoded and counted once its 128 bits have been received, whether
or not the rest of its frame follows.

A loss is declared at the alignment word of a frame, which ends before its
header, so the loss always comes before that frame's header decision. The
frame at which the loss is declared delivers no block. Its header is neither
decoded nor counted, no beat of its block reaches the decoder, and it adds
nothing to ``CNT_UNCORR``, ``CNT_CORR_ONES`` or ``CNT_CORR_ZEROS``. The frame
before it was received in sync, and its block is delivered whole, with its
own marking and counts, although its last bits leave the deframer after the
loss.

HD decoder
----------

Window
~~~~~~

The decoder holds W complete blocks (``RX_CFG.WINDOW``, 5 to 8), the block
that arrives and the block that leaves. A period is the time between two frame
starts on the line. Block 0 is the oldest complete block. Pair k, for k = 1 to
W-1, is formed by the columns of block k-1 and the rows of block k, so
component j of pair k is component j of block k as defined above. In each
period the decoder runs ``passes`` passes over the W-1 pairs, where passes is
the value of ``RX_PASSES`` for the mode's m. Block 0 is final for the
current period. A flip that falls into block 0 is discarded, and the other
flips of that decode still commit.

A pair exists only when its blocks were received in sync, in the same mode and
chain, with consecutive multiframe indices (predicted indices count) and no
loss between them. A block with ``chain_start`` forms a pair with an all-zero
predecessor: the column half of its row components is known to be zero, and a
decode that places an error there fails. Components of pairs that do not exist
are never decoded.

A block with a header error carries the predicted mode, index and chain, so it
forms a pair with its predecessor like any other block. When the frame is in
fact the first of a new chain, such as after a far-end restart, that pair is
wrong, and its decodes can flip bits of the older block. The older block is
therefore marked uncorrectable at its output (Output, latency and loss).

The window store keeps W + 1 block slots in three planes, and its bank layout
and memory budget are given in the HD window store note (Memory budget).

Engines, slots and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~

E engines (64 in the product) take E consecutive components of one pair in a
slot. A sweep is the m/E slots of one pair, and a pass sweeps the W-1 pairs in
the order given by the scheduler. An engine reads the stored syndrome of its
component at issue and returns up to t error positions. A decode fails when
the locator has more than t roots, a root lies outside the shortened length,
the error count and the overall parity disagree, or a position falls in an
all-zero predecessor. All flips of one slot commit together exactly L_D = 16
cycles after issue. A read sees every commit of earlier cycles.

The engine finds the error locator of degree nu <= t from S1 to S_(2t-1)
and its nu roots. When ``P XOR (nu mod 2) = 1`` the extended parity bit
``c_(2m-1)`` is in error as well, and the decode fails when nu plus that bit
exceeds t. A zero syndrome with P = 1 flips only the extended parity bit.

A commit of a flip at bit b toggles b, updates the syndrome of the component
that found it and the syndrome of the crossing component (row-half flips of
pair k cross into pair k+1, column-half flips into pair k-1).

The engine returns with each position b its error location X = alpha^e, with
e = 2m-2-b, and the component that found the flip adds X^k to S_k for
k = 1, 3, 5, 7. A flip of the extended parity bit has no error location and
changes P only. The store forms the powers from X, and a commit still lands
L_D = 16 cycles after issue.

Each decode in flight keeps a record of the flips that are committed in its
own component from its read cycle, inclusive, up to its commit cycle,
exclusive. They can come from a crossing decode or from an earlier decode of
the same component. Every committed flip is one recording, so a bit that is
flipped twice in flight is recorded twice, and a flip that a decode does not
commit is not recorded anywhere. Two commits in one cycle never touch the same
bit, so the recordings of one cycle are distinct positions. The record holds
the number of recordings, saturating at three, and the positions of the first
two.

At its commit the decode compares the record with its own positions, which
are the positions that the engine found before any discard. A position
recorded exactly once has changed in flight. A position recorded twice has
been flipped and flipped back, so it is unchanged and the decode treats that
bit as not flipped. The outcome is one of the following.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Recordings
     - Condition
     - Committed
   * - none
     -
     - every own position
   * - one, at r
     - r is an own position
     - every own position except r
   * - one, at r
     - r is not an own position
     - nothing (dropped)
   * - two, at r1 and r2 != r1
     - r1 and r2 are own positions
     - every own position except r1 and r2
   * - two, at r1 and r2 != r1
     - r1 or r2 is not an own position
     - nothing (dropped)
   * - two, both at r
     -
     - every own position, r included when it is one
   * - three or more
     -
     - nothing (dropped)

A decode whose changed positions are all its own has been overtaken by
commits that agree with it. Its remaining flips take the component to exactly
the codeword that the engine found, and the stored syndromes see exactly the
flips that were committed. A doubly recorded position does not count as
agreement. A third recording after a double drops the decode, because the
record no longer holds the third position. The pair 1 discard then removes
the column-half positions from what is committed.

In operation a record never holds one position twice. A decode never commits
a position that its record holds as changed, so two commits of one bit are at
least L_D + 1 cycles apart, and a window of L_D cycles sees at most one of
them. The outcome for a double is specified all the same.

A decode counts in ``CNT_DECODE_DROP`` when it is dropped and the engine found
at least one position for it. A decode that commits only part of its
positions, or none of them because all were overtaken, is not a drop. A
decode that fails or finds no position commits nothing and is never counted.

We adopted this rule over the earlier one, which dropped a decode whole when
any of its own positions had been recorded, because it never gave more output
errors in the decoder model. Both rules ran on the same 1,000 frames per
setting (ten seeds of 100 frames, E = 64) with ``make conflict-rules``:

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 18 18

   * - Setting
     - BER
     - Output bit errors, old / new
     - Uncorrectable blocks, old / new
     - Decodes dropped, old / new
   * - m = 256, t = 4, W = 7, 2 passes
     - 1.0e-2
     - 3,870 / 3,621
     - 41 / 37
     - 32,717 / 10,102
   * - m = 256, t = 4, W = 7, 2 passes
     - 1.1e-2
     - 8,134 / 7,641
     - 336 / 71
     - 48,876 / 12,914
   * - m = 512, t = 2, W = 7, 2 passes
     - 2.0e-3
     - 2,382 / 2,366
     - 32 / 31
     - 1,150 / 324
   * - m = 512, t = 2, W = 7, 2 passes
     - 2.3e-3
     - 4,754 / 4,688
     - 124 / 94
     - 3,296 / 1,412
   * - m = 256, t = 4, W = 5, 3 passes
     - 6e-3
     - 386 / 386
     - 20 / 20
     - 200,595 / 52,202

Most of the remaining output errors fall in the first W + 1 blocks after
lock under both rules. An uncorrectable block includes one marked for a
header error.

Configuration limit
~~~~~~~~~~~~~~~~~~~

A receive configuration is valid when
``passes(m) * (W - 1) * 1280 <= E * m`` for all five m and every passes value
is at least 1. The check runs at ``RX_COMMIT``. A configuration that fails is
rejected with ``IRQ_STATUS.RX_CFG_REJECTED``, and the active configuration
stays.

A set with the W in force applies at the next receive frame boundary, and its
passes take effect from the next period to start (period f - 1, in cycle
c(f) + D_P, for a set applied at frame f). A set that changes W is taken at
that boundary but waits until the window is empty, which happens at a receive
mode change (see Schedule), after a loss or at an RX soft reset. A window that
holds no block at the boundary takes the set there without a wait, and a block
that enters in the cycle of the boundary counts as held. During the wait:

* the whole old set stays active, with its ``TOL`` and ``PRBS_CHK_EN``, and
  ``RX_ACTIVE`` and ``RX_PASSES_ACTIVE`` read it;
* ``STATUS.RX_CFG_WAIT`` is set, and ``STATUS.RX_COMMIT_PENDING`` reads 0
  unless a later commit is pending;
* a later commit replaces the waiting set at its own boundary. If its W is
  the W in force, it becomes active there and the wait ends.

The waiting set becomes active, and ``IRQ_STATUS.RX_CFG_APPLIED`` is set, in
the cycle in which the decoder loads its W and passes.

Schedule
~~~~~~~~

The decoder keeps time in periods. Let c(n) be the cycle in which the line word
holding the first header bit of frame n is accepted at ``i_rx_line_data``.
Period n is the period in which block n is the newest complete block, and it
starts in cycle P(n) = c(n+1) + D_P with D_P = 20. Block n is fully received
when the word holding the first header bit of frame n+1 arrives, so D_P covers
the aligner, the deframer and the syndrome ingest.

A period issues N = passes * (W - 1) * m / E slots, one per cycle, in cycles
P(n) to P(n) + N - 1. The configuration limit keeps N below the frame period
of a continuous line. A slot that would issue in or after cycle P(n+1) is not
issued, which happens only when the line delivers frames faster than the
configuration allows (for example at a reduced E). Slots are ordered pass by
pass. A pass takes the pairs in the order odd k ascending, then even k
ascending (1, 3, 2, 4 for W = 5 and 1, 3, 5, 2, 4, 6 for W = 7). A sweep
takes components 0 to E-1 in its first slot, E to 2E-1 in the next, and so on
to m-1. Block 0 of period n is block n-W+1. A slot whose pair does not exist,
or whose blocks have not been received, is idle and keeps its cycle, so the
cycle of every slot depends only on the configuration and P(n).

A decode issued in cycle i reads the syndromes as they stand after every
commit of cycles before i, and commits in cycle i + L_D. Decodes keep the
period they were issued in for every rule below, although a commit of the
last slots lands in the next period. In particular, the flips that are
discarded because they fall into block 0 are those in the column half of
pair 1 of the issuing period.

The first block of a chain (``chain_start``) forms pair (zero, block) with an
all-zero predecessor. A block whose pair does not exist is not paired with
its predecessor, and its row components are never issued. A commit updates
the crossing component also when the crossing pair is the pair still being
formed with the arriving block. A column-half flip can only come from a pair
with a real predecessor, so a crossing into a pair that does not exist never
happens.

After a loss no new block enters the window. P(n+1) - P(n) of the last
period before the loss is repeated (flywheel), so the blocks in the window are
decoded and output at their normal times. The flywheel step is c(L+1) -
c(L), where frame L+1 is the frame at which the loss is declared. When the
line stops without a loss, the last period issues all its slots. Once the last block received before
the loss has left, the window is empty and the period timer stops. It starts
again with the first block after sync returns, and the skipped frames count in
``CNT_LOF_FRAMES``. One count is added in cycle P(n) - 3, when the decoder
prepares flywheel period n, for every flywheel period in which no block enters
the window. While the window is empty the flywheel step still marks these
periods, although no slot issues. The count ends with the block b that opens a
new window, and a period prepared in or before cycle g(b) + 11, in which the
first beat of block b reaches the decoder, still counts. Here g(b) is the cycle
in which the line word that completes row R - 1 of block b is accepted, with
R = 8 at m = 256, 5 at m = 320 and 4 otherwise, so on a continuous line that
cycle is h(b) + 12 or h(b) + 13 (h as defined below). An RX soft reset ends
the count, so a period prepared in or before the first cycle of the reset
counts. A loss before the first window after a reset or an RX soft reset adds
none.

A mode change starts an empty window. When the first block of the new mode
arrives, the drain blocks of the old mode that are still in the window are
discarded without output, and the periods of the new mode start with that
block. Let n be the first frame of the new mode and h(n) the cycle in which
the line word holding header bit 127 of frame n is accepted. The decoder has
the header decision of frame n from cycle h(n) + D_H with D_H = 13. The last
period of the old mode ends in cycle E(n) = c(n) + D_P when
h(n) + D_H <= c(n) + D_P - 3, and in cycle E(n) = h(n) + D_H otherwise,
because the decoder prepares each period three cycles ahead of its start.
Slots of the old mode issue only in cycles before E(n), and only old blocks
whose output starts before E(n) leave the window. A gap in the line between the
header of frame n and the rest of its block does not move E(n). A gap inside
the header moves it, and the slots of the old mode that issue after
c(n) + D_P then decode only blocks that are discarded, although their drops
still count in ``CNT_DECODE_DROP``. With a continuous line h(n) is at most
c(n) + 1, so E(n) = c(n) + D_P. W and the passes
values held by ``STATUS.RX_CFG_WAIT`` apply at this point, and also when the
window is empty after a loss or an RX soft reset.

Output, latency and loss
~~~~~~~~~~~~~~~~~~~~~~~~

Output of block b starts in cycle
``max(c(b) + ceil(W * T) + OFFSET, c(b+W) + OFFSET, h(b+W) + D_H)``
with OFFSET = 44, where T = (128 + m^2) / 1280 and h and D_H are as under
Schedule. When period b+W-1 is a flywheel period, c(b+W) stands for
P(b+W-1) - D_P and the third term is dropped. The third term holds the output
until the header decision of frame b+W is known, so that a mode change can
still discard the block. It is the larger one only when a gap in the line
splits the header of frame b+W. Block b was last written
by the decodes of period b+W-2, whose commits have all landed by then. With a
continuous line the first term is the larger one, so the latency from line
input to client output is fixed per mode and the same for every error pattern
and every frame. It is at most ``(W + 1) * T + 256`` cycles.

The output bit is the received bit XOR every committed flip. A corrected one
is a received 1 that was flipped, and a corrected zero a received 0 that was
flipped. Both count over information and parity bits in ``CNT_CORR_ONES`` and
``CNT_CORR_ZEROS``.

``LATENCY`` is updated with the first client word of every block that carries
payload, so a block with a payload count of 0 leaves it unchanged. The first
line bit of a block is frame bit 128, and the count runs from the cycle in
which the line word holding it is accepted to the cycle in which the first
word is presented at ``o_rx_tdata``.

Block b is uncorrectable when, in cycle P(b+W-1) + L_D of the period in
which it is block 0, any row component of its own pair or any column
component of the pair it forms with block b+1 has a nonzero syndrome. A
syndrome is nonzero when any of S_1 to S_(2t-1) or P is nonzero. That is
the state after every decode of the periods before. A pair that does not exist
is not checked. A block whose own header was a header error (counted in
``CNT_HDR_ERR``) is uncorrectable as well, whatever its syndromes. Its mode
is only predicted, and after a t change at one m that the receiver has not
taken yet, a block of the new t read in the old layout can show zero
syndromes, because a codeword of a larger t is also a codeword of a smaller
one.

Block b is also uncorrectable when block b+1 forms a pair with it and had a
header error. A block b+1 with ``chain_start`` pairs with the all-zero block
and does not mark block b, and neither does a block b+1 that does not pair
(after a loss, at a receive mode change, or when block b+1 was never
received). The mark depends only on the header outcomes and pairing of frames b
and b+1, never on a cycle. The header decision of frame b+1 comes in cycle
h(b+1) + D_H, before block b+1 enters the window and so before any decode of
the pair (b, b+1), and the mark is taken with the syndrome check in cycle
P(b+W-1) + L_D. The block is marked whatever its syndromes. The mark changes
no output bit and no ``bip8`` comparison. A header error in a frame that
pairs with its predecessor therefore marks two blocks, its own and the one
before it.

An uncorrectable block counts once in ``CNT_UNCORR`` and its client
words carry ``o_rx_tuser``. A block that leaves the window without output
(after a mode change) is neither counted nor checked.

The ``bip8`` field of an output block is compared with the BIP-8 of the block
output before it only when the two blocks form a pair, as defined under
Window, and neither had a header error. The block that opens a window has no
pair with the block before it, even when the headers continue one chain. After
a loss, a block n enters only when the window is empty and c(n) is no earlier
than the output start of the last block received before the loss. The blocks
that arrive before it are not output, and the comparison starts again with the
second block of the new window. Drain blocks that are output are compared with
each other like any other blocks.

Registers
---------

All registers are 32 bits wide at word addresses. APB transfers complete in
the access phase with ``o_pready`` high, except in the cycles of a block reset
given under Resets, when ``o_pready`` is low. A transfer to an unmapped
address, or to an address with ``i_paddr[1:0]`` not zero, completes with
``o_pslverr`` high, reads 0 and writes nothing. A write to a RO register
completes with ``o_pslverr`` low and changes nothing. ``i_pstrb`` masks the
bytes of every write, including W1C, W1S and write-only registers. Reserved
bits read 0.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D53_0001 HD, 0x4D53_0002 SD
     - build identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - 0 ``TX_SRST``, 1 ``RX_SRST``
   * - 0x008
     - ``STATUS``
     - RO
     - see fields
     - 1:0 ``RX_STATE`` (0 hunt, 1 presync, 2 sync), 3:2 ``RX_ROTATION``
       (0, 90, 180, 270 degrees) of the last hunt match, 4
       ``TX_COMMIT_PENDING``, 5 ``RX_COMMIT_PENDING``, 6 ``TX_DRAIN``, 7
       ``RX_CFG_WAIT``, 13:8 ``RX_MODE``, 14 ``RX_MODE_VALID`` (1 once a
       header has given the mode since sync was gained, 0 out of sync), 15
       ``PRBS_LOCK``, 21:16 ``TX_MODE`` (mode of the frame being sent,
       updated at each frame start, and 8 HD or 1 SD from ``i_rst_n`` or
       ``CTRL.TX_SRST`` until the next frame starts, whatever ``TX_ACTIVE``
       holds)
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``TX_CFG_APPLIED``, 1 ``TX_CFG_REJECTED``, 2 ``RX_CFG_APPLIED``, 3
       ``RX_CFG_REJECTED``, 4 ``SYNC``, 5 ``LOF``, 6 ``LOM``, 7
       ``HDR_ERROR``, 8 ``UNCORRECTABLE``, 9 ``TX_UNDERRUN``, 10
       ``SD_OVERRUN``, 11 ``PRBS_ERROR``, 12 ``RX_MODE_CHANGE``, 13
       ``PRBS_LOSS``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``BUILD_ID``
     - RO
     - 0x0100_4000 HD at 64 engines, 0x0100_1001 SD
     - 7:0 ``BUILD`` (0 HD, 1 SD), 15:8 ``ENGINES`` (E, the decoder engines
       of the build, for example 0x10 at 16), 23:16 ``MINOR``, 31:24
       ``MAJOR`` (version 1.0)
   * - 0x020
     - ``TX_CFG``
     - RW
     - 0x0000_0008 HD, 0x0000_0001 SD
     - 5:0 ``MODE``, 8 ``PRBS_EN``
   * - 0x024
     - ``TX_OH_USER``
     - RW
     - 0
     - 31:0 user overhead
   * - 0x028
     - ``TX_COMMIT``
     - W1S
     - 0
     - 0 ``COMMIT``: write 1 to request; reads 1 while pending
   * - 0x02C
     - ``TX_ACTIVE``
     - RO
     - 0x0000_0008 HD, 0x0000_0001 SD
     - active ``TX_CFG``
   * - 0x030
     - ``RX_CFG``
     - RW
     - 0x0000_6007
     - 3:0 ``WINDOW``, 8 ``PRBS_CHK_EN``, 15:12 ``TOL``
   * - 0x034
     - ``RX_PASSES``
     - RW
     - 0x0004_3322
     - 3:0 passes at m = 256, 7:4 m = 320, 11:8 m = 384, 15:12 m = 448,
       19:16 m = 512
   * - 0x038
     - ``RX_COMMIT``
     - W1S
     - 0
     - 0 ``COMMIT``: write 1 to request; reads 1 while pending
   * - 0x03C
     - ``RX_ACTIVE``
     - RO
     - 0x0000_6007
     - active ``RX_CFG``
   * - 0x040
     - ``RX_PASSES_ACTIVE``
     - RO
     - 0x0004_3322
     - active ``RX_PASSES``
   * - 0x044
     - ``RX_OH_USER``
     - RO
     - 0
     - ``user`` of the last block output
   * - 0x048
     - ``RX_OH_STATUS``
     - RO
     - 0
     - 7:0 payload count used (0 when the majority is above C_max), 8
       ``remote_defect``, 9 ``remote_uncorrectable``, 15:10 remote mode from
       ``config_echo``, all of the last block output
   * - 0x050
     - ``LATENCY``
     - RO
     - 0
     - 15:0 cycles from the first line bit of the last block output to its
       first client word
   * - 0x060
     - ``CNT_SNAPSHOT``
     - WO
     - 0
     - write 1 to bit 0 to copy every counter into its snapshot, reads 0
   * - 0x100 + 8i
     - ``CNT_<name>`` low
     - RO
     - 0
     - bits 31:0 of snapshot i
   * - 0x104 + 8i
     - ``CNT_<name>`` high
     - RO
     - 0
     - bits 63:32 of snapshot i

.. list-table:: Counters
   :header-rows: 1
   :widths: 8 22 70

   * - i
     - Name
     - Counts
   * - 0
     - ``CORR_ONES``
     - received 1 bits flipped by the decoder
   * - 1
     - ``CORR_ZEROS``
     - received 0 bits flipped by the decoder
   * - 2
     - ``UNCORR``
     - uncorrectable blocks output
   * - 3
     - ``LOF``
     - losses of frame
   * - 4
     - ``LOF_FRAMES``
     - frame periods without a block entering the window after a loss
   * - 5
     - ``LOM``
     - decoded headers whose index is not the predicted one
   * - 6
     - ``HDR_ERR``
     - header errors
   * - 7
     - ``PRBS_ERR``
     - PRBS31 bit errors
   * - 8
     - ``BIP_ERR``
     - BIP-8 bit differences
   * - 9
     - ``TX_UNDERRUN``
     - transmit line underrun cycles
   * - 10
     - ``SD_OVERRUN``
     - SD frames that arrived too early
   * - 11
     - ``TX_FRAMES``
     - frames started by the frame builder, including frames cut short by a
       transmit soft reset
   * - 12
     - ``RX_FRAMES``
     - blocks output by the receiver
   * - 13
     - ``DECODE_DROP``
     - decodes dropped by conflict arbitration
   * - 14
     - ``TX_WORDS``
     - client words taken
   * - 15
     - ``RX_WORDS``
     - client words delivered

The SD build has no decoding window. ``RX_CFG.WINDOW`` and ``RX_PASSES`` keep
what is written and read back as in the HD build, but they have no effect. A
receive set is checked only against the ranges of the configuration limit
(``WINDOW`` from 5 to 8 and every passes value at least 1), because the SD
build has no decoding window for its engines to fill. A set that changes W applies at its frame boundary
like any other, so ``STATUS.RX_CFG_WAIT`` and ``CNT_DECODE_DROP`` read
0. ``CNT_SD_OVERRUN`` and ``IRQ_STATUS.SD_OVERRUN`` are driven only in the SD
build.

Shadow and commit
~~~~~~~~~~~~~~~~~

``TX_CFG`` and ``TX_OH_USER`` are the transmit shadow set, and ``RX_CFG``
and ``RX_PASSES`` the receive shadow set. A write of 1 to a commit register
marks the set pending. The transmitter applies its pending set at its next
frame boundary, and the receiver at its next frame boundary (a frame start in
the receive stream, or at once when not in sync). A receive set that changes W
then waits for an empty window as given under Configuration limit. A direction
held in soft reset applies its set in the cycle after the commit write, so the
active set reads back changed from the second cycle after the write. Applying
sets ``IRQ_STATUS.TX_CFG_APPLIED`` or ``RX_CFG_APPLIED``. ``TX_ACTIVE``,
``RX_ACTIVE`` and ``RX_PASSES_ACTIVE`` read the set in force.

The receive boundary of frame f is cycle c(f) + 5, in which the aligner flags
its start (c as under HD decoder, Schedule), so a receive commit whose access
phase is before that cycle applies at frame f. A receive set applied at the
start of frame f judges the alignment words from frame f + 1 on. The alignment
word of frame f is judged before its frame start is given, so it keeps the
tolerance of the set before. This holds in both builds, also for a set that has
waited for an empty window.

The transmit boundary is defined by the frame counter. Let F(n) be the cycle
in which ``CNT_TX_FRAMES`` counts frame n, so that a ``CNT_SNAPSHOT`` written
in F(n) reads the count without frame n and one written in F(n) + 1 includes
it. The transmit boundary of frame n is cycle F(n) - 1. A transmit commit
whose APB access phase is in cycle c applies from the first frame n with
c < F(n) - 1, which is the first frame counted two or more cycles after the
access phase. A commit in the boundary cycle of frame n therefore reaches
frame n + 1. The rule also holds while the line port holds the transmitter
back. A commit made during a drain is held as given under Mode change and then
follows the same rule. The line port does not give the boundary, because the
delay from the count to the first line word of a frame depends on the fill of
the encoder and the gearbox.

A transmit set whose mode is invalid, or an SD mode in the HD build (an HD
mode in the SD build), is rejected at the commit: ``TX_CFG_REJECTED`` is set,
nothing is pending (an earlier pending commit is cleared too) and the active
set stays. A receive set is checked against the configuration limit at the
commit in the same way. Because the shadow can be written while a commit is
pending, the set is checked again when it is applied, and a set that fails
then is rejected in the same way.

Where a software access and a hardware update meet:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - W1C of an ``IRQ_STATUS`` bit in the cycle hardware sets it
     - the bit stays set
   * - shadow write in the cycle the set is applied
     - the applied set holds the value from before the write; the new value
       stays in the shadow and needs another commit
   * - commit write while a commit is pending
     - one commit stays pending; the set applied is the shadow at the
       boundary
   * - commit write in the cycle the set is applied
     - the commit stays pending and the shadow is applied again at the next
       boundary
   * - transmit commit in the boundary cycle F(n) - 1 of frame n
     - frame n keeps the old set and frame n + 1 is the first with the new
       one
   * - receive commit while another set waits for an empty window
     - the later set replaces the waiting one when it applies
   * - ``CNT_SNAPSHOT`` in a cycle in which a counter increments
     - the snapshot holds the value before the increment; the increment is
       kept in the live counter
   * - read of a snapshot half
     - returns the snapshot; both halves come from the same snapshot
   * - soft reset bit written while a commit is pending
     - the set is applied in the cycle after the ``CTRL`` write, the cycle in
       which the reset takes effect

Counters are 64 bits, count from ``i_rst_n``, wrap at 2^64 and are not
cleared by the soft resets.
