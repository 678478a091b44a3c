HD window store
===============

The window store keeps the received bits and the committed flips of every
block slot of the HD decoder, and it reads the oldest block out row by row. It
has three planes, each with ``SLOTS`` slots of up to ``M_MAX`` x ``M_MAX``
bits. The data plane holds the received bits, which are never modified, so the
output can count corrected ones and zeros exactly. The two flip planes hold
the flips that commits have toggled. An output row is the data row XOR the row
flips XOR the column flips of that row.

The store is built from ``msn_ram_1r1w`` instances. Each macro has one read
port and one write port, and read data appears one cycle after the read and is
registered once more before use.

Planes and banks
----------------

The flip planes are banked by index mod 128 for every engine count, so the
structure and the fill bandwidth do not change with E. A tile is 64 x 64 bits,
and bank addresses are ``{slot, group}``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 20 20

   * - Plane
     - Word
     - Bank
     - Group
     - Size at 9 slots
   * - data
     - one row, ``M_MAX`` bits
     - row mod 8
     - row / 8
     - 8 banks of 576 x 512
   * - row flips
     - 64 bits of row r, columns 64t to 64t+63
     - (r mod 128, t)
     - r / 128
     - 1024 banks of 36 x 64
   * - column flips
     - 64 bits of column c, rows 64t to 64t+63
     - (c mod 128, t)
     - c / 128
     - 1024 banks of 36 x 64

Lines 0 to 63 form half 0 and lines 64 to 127 half 1. E must divide 64, and
the lines of each half are split into line groups of E lines (one group per
half at E = 64, four at E = 16).

Commit mapping
--------------

A commit slot covers components j0 to j0+E-1, where j0 is a multiple of E. Its
row flips stay in rows j0 to j0+E-1 of the pair's block and its column flips
in columns j0 to j0+E-1 of the predecessor block. Both fall into line group
``(j0 mod 128) / E`` at group address ``j0 / 128``, and engine e meets line
``(j0 mod 128) + e``. The commit fabric is therefore fixed wiring: line l
takes engine ``l mod E`` and is enabled when ``(j0 mod 128) / E = l / E``.
At E = 64 this is one half per slot, and at E = 16 four consecutive slots
use the four groups of one half before the sweep moves to the other half.

Commit pipeline
---------------

A commit is a read-modify-write of every flip word that holds at least one of
the slot's flips. Two flips of one engine in the same word are merged into one
toggle mask.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - 0
     - The commit bus is registered. Each position is split into plane, tile
       and bit with the m of the pair's block (s >= m is a row flip at column
       s-m).
   * - 1
     - Every bank of the commit's line group that holds a flip is read at
       ``{pair, j0 / 128}`` (row plane) or ``{prev(pair), j0 / 128}``
       (column plane). The word's valid bit is sampled.
   * - 2
     - The macro returns the word, and it is registered, forced to zero when
       the valid bit was clear.
   * - 3
     - The toggle mask is decoded from the delayed flip list, and the word
       XOR the mask is written back. The valid bit is set.

A read of a word in cycles 2 or 3 of an earlier commit to the same word would
miss that commit. The scheduler never does this, because a sweep covers
different components in each slot and the same pair returns only after the
other W-2 sweeps. The ``rmw_hazard_a`` assertion checks it in every bank.

Band fill
---------

The output works on bands of 64 rows, held in two buffers of 64 x ``M_MAX``
flops. Band i is filled into buffer ``i mod 2`` by two kinds of reads:

* a column read takes the 64 column segments of tile row i in one half at
  one group address, which are transposed into 64 columns of the band;
* a row read takes the 64 rows of the band, which all sit in half
  ``i mod 2`` at group ``i / 2``, across every tile column.

A band therefore needs m/64 column reads, alternating between the halves, and
one row read, at every E. The row and column planes are separate macros, so a
row read and a column read can issue in the same cycle.

Each line group keeps its own count of the reads it has issued for the band,
and it issues in every cycle in which no commit uses it. A commit then holds
back only E lines, and at E = 16 a group of the busy half is free in three of
four cycles. Reads land in the band two cycles after issue and are XORed in,
so their order does not matter. The band is ready when every group has
issued its reads and the last of them has landed.

With m/64 odd at E = 64 (m = 320 and 448), the last slot of a sweep and the
first slot of the next use the same half, so at m = 320 half 0 is busy in
three of every five cycles. These cases set the longest band 0 fills in the
lead table below.

A buffer is cleared at block start and when the last row of its band is
output. The fill of band i+2 may issue in the cycle the release of band i is
issued, because its data lands after the clear.

A fill read is the last use of a flip word for its block, so it clears the
word's valid bit. Words that the output never reads keep their valid bit, so
a block that leaves without output must be discarded with ``i_discard``,
which clears the valid bits of the whole slot in both planes.

Output
------

The first beat of a block is issued a fixed lead after ``i_out_start``, and
each later beat one cycle after the one before, so the output time does not
depend on the commits. The lead is the longest fill of band 0 plus the three
cycles from its last read to ``ready_r``, which the band-fill bound below
derives for E = 64. With fewer engines a commit holds back fewer lines, and
the same script run with ``--engines 32`` or ``--engines 16`` finds at least
one cycle of slack in every configuration legal at that E. A commit in every
cycle, as in a truncated period, is run by the unit testbench at E = 16.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - m
     - Rows per beat
     - Beats
     - First beat after ``i_out_start`` (cycles)
   * - 256
     - 8
     - 32
     - 7
   * - 320
     - 5
     - 64
     - 11
   * - 384
     - 4
     - 96
     - 9
   * - 448
     - 4
     - 112
     - 13
   * - 512
     - 4
     - 128
     - 11

The ``band_due_a`` assertion checks that the bands of the first and last row
of every beat are ready when the beat is issued, so a beat never waits. With
five rows per beat (m = 320) a beat can span two bands, and both buffers are
then read. The data plane is read for the beat's rows in the same cycle, and
two cycles later the rows are XORed with the flip rows captured from the band.
Beats leave one cycle later. The corrected ones and zeros of a beat are
counted over 64-bit chunks in the next cycle and summed in the one after, and
``o_corr_last`` marks the count of the block's last beat.

Band-fill bound
---------------

The commit schedule depends only on the configuration, so the fill of every
band has a worst case that can be computed ahead of time. We count cycles from
the one in which ``i_out_start`` is high and take E = 64.

* The commit read of a slot with first component j0 uses line group
  (j0 / 64) mod 2, which is one half of the lines. The other half is free for
  fill reads in that cycle. A sweep steps j0 by 64 from 0 to m-64.
* Band i needs ceil(m/128) column reads from half 0 and floor(m/128) from
  half 1. Its row read goes to half i mod 2 in the same cycle as a column
  read, so it costs no extra cycle.
* Band 0 starts in cycle 1 and band 1 in the cycle after band 0 is done. Band
  i >= 2 starts at the beat that releases band i-2, or after band i-1 if that
  is later.
* A band is ready three cycles after its last read, and the first beat of band
  i is issued in cycle lead + floor(64i / K), with K rows per beat.

Let F be the longest fill of one band over every start cycle. With m/64 even
the halves alternate through the sweep, so each half is free in every other
commit cycle and F = m/64. With m/64 odd, half 0 also takes the last slot of
one sweep and the first of the next. At m = 320 it is free in only two cycles
of five, so its three reads can take eight cycles. At m = 448 its four reads
can take ten. Idle slots and the idle cycles at the end of a period only free
more cycles.

Band 0 is ready in cycle F + 3 at the latest, which is the lead, so it has no
slack in the worst case. A later band has the cycles between the beat that
releases band i-2 and its own first beat, which are 9 beats at K = 8, 13 at
K = 5 and 17 at K = 4. Band i-1 is always done before that release, so band i
starts at the release, and its slack is that span minus F minus 2. Band 1 has
more, because it starts before the first beat.

``doc/hd_window_bound.py`` generates the table below. It simulates the fill
policy of ``msn_hd_window_band`` cycle by cycle for each of the 64 legal
(m, W, passes) at E = 64, for every period length from floor(T) up to the
length at which the next period's commits no longer reach the output, and
for every start phase of the output within the period. Its first table lists
each configuration, and the summary below is its second. N is the number of
commit slots per period, and the slack is in cycles. The scheduled start is
P(n) + 24 or P(n) + 25, which is 7 or 8 cycles after the first commit read of
period n.

.. list-table:: Band-fill bound at E = 64
   :header-rows: 1
   :widths: 8 12 12 10 10 14 16 18

   * - m
     - Legal configurations
     - N
     - Longest fill F
     - Lead
     - Slack of band 0
     - Slack of later bands
     - Slack at the scheduled start
   * - 256
     - 8
     - 16 to 48
     - 4
     - 7
     - 0
     - 3
     - 0
   * - 320
     - 11
     - 20 to 80
     - 8
     - 11
     - 0
     - 3
     - 0
   * - 384
     - 12
     - 24 to 108
     - 6
     - 9
     - 0
     - 9
     - 0
   * - 448
     - 15
     - 28 to 147
     - 10
     - 13
     - 0
     - 5
     - 1
   * - 512
     - 18
     - 32 to 200
     - 8
     - 11
     - 0
     - 7
     - 0

Every band is therefore ready by its first beat in every legal configuration
and phase, and no configuration is limited by the fill. Even the smallest N
is longer than F, so some start phase puts the whole fill of band 0 inside
the commits of one period, and band 0 has no slack in any configuration. A
shorter lead, or one more cycle in the fill path, would fail ``band_due_a``.
The script also lists the start phases at which the largest N of each m has
no slack, and the unit testbench runs three of them per m.

Port table
----------

The tables give every operation of a bank, its port and its cycle, with the
commit bus or beat request in cycle 0.

.. list-table:: Row-flip and column-flip banks
   :header-rows: 1
   :widths: 28 18 18 36

   * - Operation
     - Read port
     - Write port
     - Condition
   * - commit read
     - cycle 1
     - never
     - bank in the commit's line group and holding a flip
   * - commit write
     - never
     - cycle 3
     - same bank as the read in cycle 1
   * - band fill read
     - issue cycle
     - never
     - bank in a line group with no commit read in that cycle

.. list-table:: Data banks
   :header-rows: 1
   :widths: 28 18 18 36

   * - Operation
     - Read port
     - Write port
     - Condition
   * - ingest
     - never
     - cycle 1
     - bank holds one of the beat's K rows
   * - output beat
     - issue cycle
     - never
     - bank holds one of the beat's K rows

Each flip bank has one write source, the commit in cycle 3, and at most one
commit is in cycle 3 at a time. A commit read and a fill read never meet in
one bank because the fill only uses line groups the commit leaves free, which
``one_read_a`` checks in every bank. A data bank holds one of any eight
consecutive rows, so a beat uses each data bank at most once.

Measured output time
--------------------

The unit testbench (``tb_msn_hd_window``) runs one relaxed case and fifteen
line-rate cases per seed. Between them, a line-rate case is stopped two cycles
after an output start and a relaxed case follows it with a reset of exactly
one cycle. For each m the fifteen line-rate cases take the legal
configuration with the largest N at E = 64 and three start phases at which the
bound leaves band 0 no slack (``+phase`` selects one in a single case). The
period is floor(T), and the commits of a period take min(N, floor(T))
consecutive cycles in the scheduler's slot order. At E = 16 every line-rate
case has a commit in every cycle, which is what the scheduler does when it
truncates a period. The output time is from ``i_out_start`` to the last beat
at ``o_out_valid``, and the slack is the fewest cycles between a band turning
ready and its first beat. The testbench requires the output time plus the two
cycles of the count to stay below floor(T). At E = 64 it also requires a
slack of exactly 0 in these cases, which shows that the bound is reached.

.. list-table:: Line rate, seeds 1 to 3
   :header-rows: 1
   :widths: 8 6 8 10 14 14 12 14 14

   * - m
     - W
     - Passes
     - floor(T)
     - Commit cycles, E = 64 / 16
     - Start phases
     - Output time (cycles)
     - Slack, E = 64
     - Slack, E = 16
   * - 256
     - 7
     - 2
     - 51
     - 48 / 51
     - 0, 7, 50
     - 41
     - 0
     - 1
   * - 320
     - 5
     - 4
     - 80
     - 80 / 80
     - 3, 8, 78
     - 77
     - 0
     - 4
   * - 384
     - 7
     - 3
     - 115
     - 108 / 115
     - 0, 7, 114
     - 107
     - 0
     - 2
   * - 448
     - 8
     - 3
     - 156
     - 147 / 156
     - 5, 12, 131
     - 127
     - 0
     - 5
   * - 512
     - 6
     - 5
     - 204
     - 200 / 204
     - 0, 7, 203
     - 141
     - 0
     - 3

The bound script and the RTL were also compared phase by phase. With the
same configurations at E = 64 and seed 1, a single case at each of the 606
start phases of the five m (0 to floor(T) - 1) passed and measured exactly
the slack that the script gives for that phase.

The arriving block is written into the slot of the block being output, so the
output must stay ahead of ingest. The data plane does not check this, and the
scheduler must start ingest of the new block late enough.

Memory budget
-------------

The figures are for the product build, with E = 64, nine block slots (W up to
8) and m = 512. The flip planes have 128 lines at every E, so only the
commit fabric changes with E.

.. list-table:: SRAM
   :header-rows: 1
   :widths: 16 14 10 16 12 16

   * - Plane
     - Bits
     - Banks
     - Bank (words x bits)
     - Macros
     - Share of each macro used
   * - data
     - 2,359,296
     - 8
     - 576 x 512
     - 320
     - 90 %
   * - row flips
     - 2,359,296
     - 1,024
     - 36 x 64
     - 1,024
     - 28 %
   * - column flips
     - 2,359,296
     - 1,024
     - 36 x 64
     - 1,024
     - 28 %
   * - total
     - 7,077,888
     - 2,056
     -
     - 2,368
     - 36 % of 19.4 Mbit

Every macro is a fakeregfile_128x64 (8.36 x 33.6 um), so the window store
takes 0.67 mm\ :sup:`2` of macros before halos. A data bank is a grid of five
by eight macros, and its fifth row of macros holds only words 512 to 575.

.. list-table:: Flops
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Bits
   * - valid bits, both flip planes
     - 73,728
   * - flip bank read registers, both planes
     - 131,072
   * - band buffers
     - 65,536
   * - data bank read registers
     - 4,096

The layout follows from the commit bandwidth. A slot commits up to 64t flips
in one cycle. The flips of engine e all fall in line (j0 mod 128) + e of one
plane, but they can fall in any of the m/64 tiles of that line. With one
macro per line and tile, every flip word of the slot has its own read and
write port, so the read-modify-write of the whole slot takes one read cycle
and one write cycle without a queue.

The banking by index mod 128 rather than mod 64 leaves the read port for the
band fill. Consecutive slots of a sweep use alternate halves, so the read
port of a bank is free in at least every other commit cycle (two of five in
half 0 at m = 320) and in every idle cycle. The write port carries only
commit writes. The price is depth, because a bank holds only its nine slots
of four group addresses, and 72 % of each flip macro is unused.

The data plane is written by ingest and read by the output, up to eight rows
per beat on both sides. Rows are banked by row mod 8 with one row per word, so
a beat uses each bank at most once on each port.

RAM wrapper
~~~~~~~~~~~

Every array that needs SRAM is an ``msn_ram_1r1w``. In the synthesis build
(``MSN_ASAP7_MACROS``, set in ``syn/config.mk``) the wrapper tiles the array
onto a grid of ceil(DEPTH/128) x ceil(WIDTH/64) fakeregfile_128x64 macros,
and the upper address bits select the macro row. No wrapper instance becomes
flops. The fakeram7 macros are not used because their single address port
cannot take a read and a write in one cycle. Without the define the wrapper
is a behavioural array for simulation, lint and elaboration.

Storage that is cleared per slot, read many words at a time or read in full
every cycle is written as flops in its own unit and never goes through the
wrapper. Here that is the valid bits, the band buffers and the read
registers.

Window total
~~~~~~~~~~~~

The requirements give 2 Mbit of window at m = 512, which is eight blocks of
512 x 512 received bits. The window holds 7.08 Mbit of SRAM in 2,368 macros
and 274 kbit of flops. It has nine block slots because the arriving block is
written into the slot of the block being output, behind its read pointer,
while up to eight complete blocks are decoded. Each slot is kept three times. The
received bits stay unmodified, so corrected ones and zeros are counted
exactly, and the row and column flips have planes of their own, banked so
that every flip of a slot commits in one cycle while the output reads a
column tile per cycle.
