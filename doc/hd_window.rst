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
depend on the commits. The lead is the longest fill of band 0 over E = 16, 32
and 64, every configuration within the limit, at E = 16 and 32 also the
truncated schedule that has a commit in every cycle, and every phase of the
slot order against the output start. We worked it out cycle by cycle for each m, and it is the same
at every E. At E = 64 the line-rate cases of the unit
testbench reach it with no cycle to spare.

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

The unit testbench (``tb_msn_hd_window``) runs one relaxed case and five
line-rate cases per seed. At line rate the period is floor(T), and commits
take min(N, period) consecutive cycles from a random phase, in the
scheduler's slot order. At E = 16 every case but the relaxed one has a
commit in every cycle, which is what the scheduler does when the
configuration exceeds the limit and truncates the period. The output time is
from ``i_out_start`` to the last beat at ``o_out_valid``, and the slack is
the fewest cycles between a band turning ready and its first beat, over
seeds 1 to 5. The testbench requires the output time plus the two cycles of
the count to stay below floor(T).

.. list-table:: Line rate, seeds 1 to 5
   :header-rows: 1
   :widths: 10 8 10 12 16 16 14 14

   * - m
     - W
     - Passes
     - floor(T)
     - Commit cycles, E = 64 / 16
     - Output time (cycles)
     - Slack, E = 64
     - Slack, E = 16
   * - 256
     - 7
     - 2
     - 51
     - 48 / 51
     - 41
     - 0
     - 1
   * - 320
     - 5
     - 4
     - 80
     - 80 / 80
     - 77
     - 0
     - 4
   * - 384
     - 8
     - 2
     - 115
     - 84 / 115
     - 107
     - 0
     - 2
   * - 448
     - 8
     - 3
     - 156
     - 147 / 156
     - 127
     - 1
     - 5
   * - 512
     - 8
     - 3
     - 204
     - 168 / 204
     - 141
     - 0
     - 3

The arriving block is written into the slot of the block being output, so the
output must stay ahead of ingest. The data plane does not check this, and the
scheduler must start ingest of the new block late enough.

Sizes
-----

The sizes are the same at every E, because the flip planes always have 128
lines.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Size at 9 slots
   * - data plane SRAM
     - 2.36 Mbit
   * - each flip plane SRAM
     - 2.36 Mbit
   * - valid bits, both planes
     - 73.7 kbit
   * - flip bank read registers, both planes
     - 131 kbit
   * - band buffers
     - 65.5 kbit
