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

In the tables, E is the engine count (64 in the product) and a tile is 64 x 64
bits. Bank addresses are ``{slot, group}``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 20 20

   * - Plane
     - Word
     - Bank
     - Group
     - Size at E = 64, 9 slots
   * - data
     - one row, ``M_MAX`` bits
     - row mod 8
     - row / 8
     - 8 banks of 576 x 512
   * - row flips
     - 64 bits of row r, columns 64t to 64t+63
     - (r mod 2E, t)
     - r / 2E
     - 1024 banks of 36 x 64
   * - column flips
     - 64 bits of column c, rows 64t to 64t+63
     - (c mod 2E, t)
     - c / 2E
     - 1024 banks of 36 x 64

Banks with a line index below E form half 0 and the others half 1. A commit
slot covers components j0 to j0+E-1, so its row flips stay in the rows j0 to
j0+E-1 of the pair's block and its column flips in the columns j0 to j0+E-1
of the predecessor block. Both fall into half ``(j0 / E) mod 2`` of their
plane, and engine e always meets line ``(j0 mod 2E) + e``, so the commit
fabric is fixed wiring with no crossbar.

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
     - Every bank of the commit half that holds a flip is read at
       ``{pair, j0 / 2E}`` (row plane) or ``{prev(pair), j0 / 2E}`` (column
       plane). The word's valid bit is sampled.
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

Band fill and output
--------------------

The output works on bands of 64 rows, held in two buffers of 64 x ``M_MAX``
flops. Band i is filled in buffer ``i mod 2`` by two kinds of reads, each of
which reads all banks of one half at one address:

* a column read takes the E column segments of tile row i for E consecutive
  columns, which are transposed into the band;
* a row read takes E rows of the band across all tile columns.

A band needs m/E column reads and 64/E row reads. In each cycle the fill
issues at most one read per half and plane, and only in a half that no commit
reads in that cycle. Both halves are read together when there is no commit.
Reads land in the band two cycles after issue, and the contributions are
XORed, so their order does not matter. A buffer is cleared at block start and
when its last row has been output.

A beat is issued once the bands of its first and last rows are ready. With
five rows per beat (m = 320) a beat can span two bands, and both buffers are
then read. The data plane is read for the beat's K rows in the same cycle,
and two cycles later the rows are XORed with the flip rows captured from the
band. Beats leave one cycle later. The corrected ones and zeros of a beat are
counted over 64-bit chunks in the next cycle and summed in the one after, and
``o_corr_last`` marks the count of the block's last beat.

A fill read is the last use of a flip word for its block, so it clears the
word's valid bit. Words that the output never reads keep their valid bit, so
a block that leaves without output must be discarded with ``i_discard``,
which clears the valid bits of the whole slot in both planes.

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
     - bank in the commit half and holding a flip
   * - commit write
     - never
     - cycle 3
     - same bank as the read in cycle 1
   * - band fill read
     - issue cycle
     - never
     - bank in a half with no commit read in that cycle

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
one bank because the fill only uses the half the commit leaves free, which
``one_read_a`` checks in every bank. A data bank holds one of any eight
consecutive rows, so a beat uses each data bank at most once.

Rate
----

At line rate a commit takes one half in every cycle, and within a sweep the
halves alternate. With m/E odd (m = 320 at E = 64) the last slot of a sweep
and the first slot of the next use the same half, so half 0 is busy in three
of every five cycles. The fill of a band then takes longer, but it overlaps
the output of the previous band.

.. list-table:: Output time, E = 64, commits in every slot the pattern allows
   :header-rows: 1
   :widths: 15 15 15 20 35

   * - m
     - W
     - Passes
     - Period (cycles)
     - Start to last beat, longest (cycles)
   * - 256
     - 7
     - 2
     - 51
     - 42
   * - 320
     - 5
     - 4
     - 80
     - 77

The arriving block is written into the slot of the block being output, so the
output must stay ahead of ingest. The data plane does not check this, and the
scheduler must start ingest of the new block late enough.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Item
     - E = 64
     - E = 16
   * - data plane SRAM
     - 2.36 Mbit
     - 2.36 Mbit
   * - each flip plane SRAM
     - 2.36 Mbit
     - 2.36 Mbit
   * - valid bits, both planes
     - 73.7 kbit
     - 73.7 kbit
   * - flip bank read registers, both planes
     - 131 kbit
     - 32.8 kbit
   * - band buffers
     - 65.5 kbit
     - 65.5 kbit
