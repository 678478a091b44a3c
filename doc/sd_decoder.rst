SD decoder
==========

The SD decoder runs the Chase-Pyndiah decode of the interface specification
(section "SD decoder") on an array of line engines. An engine
(``msn_sd_engine``) takes one row or column per cycle and returns its new
extrinsic values and hard decisions a fixed ``L_SD`` = 14 cycles later. It
has no stall and keeps no state between lines, so the lines of a
half-iteration can be issued in any order and with any gaps. The block
buffers, the schedule and the output buffer sit around the array and are not
part of the engine.

Engine ports
------------

All ports are on ``i_clk``. Types are in ``msn_sd_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 6 22 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset. It clears the valid pipeline, so lines
       in flight are dropped and ``o_valid`` stays low until new lines come
       through.
   * - ``i_valid``
     - in
     - 1
     - a line is presented in this cycle
   * - ``i_half``
     - in
     - ``sd_half_t``
     - half-iteration 0 to 5, which selects a_h and beta_h
   * - ``i_samples``
     - in
     - ``sd_line_samples_t``
     - 256 samples of 3 bits, entry i is position i as ``{h, q}``
   * - ``i_ext``
     - in
     - ``sd_line_soft_t``
     - 256 extrinsic values W of the previous half-iteration, 5-bit two's
       complement from -15 to 15. Half-iteration 0 ignores them, because
       a_1 is 0.
   * - ``o_valid``
     - out
     - 1
     - ``i_valid`` delayed by ``L_SD`` cycles
   * - ``o_ext``
     - out
     - ``sd_line_soft_t``
     - new extrinsic values of the line
   * - ``o_decision``
     - out
     - 256
     - decision D of the line, bit i for position i

Pipeline
--------

Each stage ends in a register. The selection runs in parallel with the base
syndromes, and the flips of the 16 candidates are decoded twice from their
locators (stages 9 and 12) because 32 locators cost far fewer flops than 16
flip vectors of 256 bits. An engine has 31,343 flops after ``make synth`` to ASAP7 cells, and
16,640 of them carry R from stage 1 to stage 13, where the extrinsic value
needs it again.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Stage
     - Work
     - Longest path
   * - 1
     - soft input R from C, W and a_h, with saturation
     - 4 x 5-bit product, rounding add, 6-bit add, saturation
   * - 2
     - base S1, S3 and parity of the hard decisions. Selection 256 to 64
       lists of four.
     - two rank merges (4-bit compares, 3-bit rank count, one-hot select). The
       syndrome XOR tree of 255 inputs is shorter.
   * - 3 to 5
     - selection 64 to 16, 16 to 4, 4 to 1
     - two rank merges
   * - 6
     - syndromes and parity of the 16 test words, and the sum of \|R\| over
       their flipped test positions
     - 256-way column lookup and a 5-input XOR
   * - 7
     - S1^3 and 1/S1^3 = S1^252 for every pattern
     - three dependent GF(2^8) multiplies (the conjugates are XOR maps)
   * - 8
     - c = (S3 + S1^3)/S1^3, the root z of z^2 + z = c by a fixed XOR map,
       the locators S1 z and S1 z + S1, and the outcome with the parity rule
     - two dependent multiplies and the XOR map
   * - 9
     - \|R\| at each correction, and whether it undoes a test flip
     - 8-bit compare with each column, 255-way AND-OR of 4 bits
   * - 10
     - metric of every pattern
     - two levels of 8-bit adds
   * - 11
     - order matrix of the 16 metrics, lower pattern first among equals
     - 7-bit compare
   * - 12
     - decision (the pattern with no other ahead of it), flips of every
       candidate, competitor masks per position
     - 8-bit compare, 16-way AND-OR, XOR
   * - 13
     - competitor metric per position, the first pattern of its mask in
       metric order
     - 16-bit AND and NOR, 16-way AND-OR of 7 bits
   * - 14
     - extrinsic value and decision per position
     - 9-bit subtract, 9-bit add, saturation

Stage budget
------------

A stage at 450 MHz on ASAP7 has 2.22 ns. We budget about three dependent
GF(2^8) multiplies or one 16-bit add per stage, which leaves margin to the
32-bit add of about 1.1 ns at the slow corner. The rank merges of the
selection compare magnitudes only, because the left list of every merge holds
lower positions than the right one and wins ties, so a merge is a 4-bit
compare followed by small selects and two of them share a stage. No stage
contains a loop over a RAM or a divide. The inverse needed by the quadratic is
the power S1^252, so the engine needs no inverse or log table.

We checked the two deepest stages against a registered 16-bit add by Yosys
synthesis to generic gates (``synth``, then ABC to two-input gates and
multiplexers) and ``ltp -noff``. This counts gate levels, not delay, so it
only compares the stages with each other.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Block
     - Gate levels
   * - 16-bit add (Brent-Kung)
     - 30
   * - ``msn_sd_eng_select``, two merges
     - 33
   * - ``msn_sd_eng_algebra``, three multiplies
     - 25

The selection stage is the longest. If layout shows it failing, it can be
split to one merge per stage, which adds four cycles to ``L_SD``.

The 256-entry column tables (alpha^(254-i) and alpha^(3(254-i))) and the
matrices of the squaring, the trace and the quadratic root are constants
computed by package functions at elaboration.

Engine count
------------

A frame needs 6 x 256 = 1,536 line decodes. At the minimum frame spacing of
124 cycles that is 12.4 decodes per cycle, and with the schedule's gaps we
need at least 13 per cycle. An engine takes one line per cycle, so the array
needs 13 engines or more.

The gaps come from the order of the half-iterations. A row half-iteration
reads bits of every column, so it can start only when the last line of the
column half-iteration before it has left the engine and been written back.
The decoder alternates between its two blocks, so the other block's
half-iteration fills this wait. With E engines a half-iteration issues for
ceil(256 / E) cycles, and each one is followed by a gap of

``g = max(0, L_SD + L_B - ceil(256 / E))``

cycles, where L_B is the turnaround of the block buffer from the engine
output to the next read. A block then takes ``6 * (ceil(256 / E) + g)``
cycles, which must stay within 124, and the rate is
``256 / (ceil(256 / E) + g)``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 44

   * - E
     - Cycles per half-iteration
     - Rate with g = 0
     - Note
   * - 13
     - 20
     - 12.8
     - below 13, because the last cycle of every half-iteration is partly
       empty
   * - 14
     - 19
     - 13.5
     - no gap while L_B is at most 5
   * - 16
     - 16
     - 16.0
     - no gap while L_B is at most 2, and 13 per cycle or more while L_B is
       at most 5

We choose 16 engines. Every half-iteration is then exactly 16 cycles, engine
e can always take the lines e, e + 16, e + 32 and so on, and the soft buffers
can be split into 16 banks by line index, so the fabric between buffers and
engines is fixed wiring. A block takes 96 cycles of issue in a period of at
least 124. The buffer design must keep L_B at or below 5 cycles, which gives
g of at most 3 and 13.5 decodes per cycle in the worst case.

Note that 14 engines reach the same 13.5 decodes per cycle at L_B = 5. The
two extra engines buy the fixed wiring and 28 spare cycles per period when
L_B is 2 or less, for about 1 million generic cells (see the results below).

Block buffers
-------------

The decoder (``msn_sd_decoder``) keeps three soft block buffers
(``msn_sd_dec_buffers``). One fills from the deframer while the other two are
decoded. An entry holds the 3-bit sample and the 5-bit extrinsic value W of a
bit.

A block is stored as 16 x 16 tiles of 16 x 16 entries, and tile (R, C) is
placed in bank (R + C) mod 16. A band of 16 rows is tile row R and a band of
16 columns is tile column C, and either one touches every bank exactly once.
A bank word is one tile, so every bank reads one word per cycle and the 16
words of a band reach the engines through a rotation by the band index and,
for columns, a transpose inside the tile. Engine e always takes line e of the
band, that is lines e, e + 16, e + 32 and so on. The address of a tile in its
bank is its tile row, so a row band reads address R in every bank and a
column band reads address (b - C) mod 16 in bank b.

Each bank has four one-read, one-write RAMs behind ``msn_ram_1r1w``: two for
the samples and two for W, each holding the upper or lower eight rows of the
tile. A fill beat holds eight rows, half a tile row, and writes one sample RAM
of every bank, so fill needs no write mask. The engines write only W, and only
the fill writes samples, so each RAM has a single writer.

.. list-table:: Ports of one bank
   :header-rows: 1
   :widths: 18 12 14 14 42

   * - RAM
     - Words x bits
     - Written by
     - Read by
     - Note
   * - samples, rows 0 to 7
     - 48 x 384
     - fill, even beats
     - issue
     - 16 tiles per buffer
   * - samples, rows 8 to 15
     - 48 x 384
     - fill, odd beats
     - issue
     -
   * - W, rows 0 to 7
     - 48 x 640
     - engine write-back
     - issue
     - read as 0 in the first half-iteration
   * - W, rows 8 to 15
     - 48 x 640
     - engine write-back
     - issue
     -

The turnaround L_B from engine output to the next read is 2 cycles. An engine
output is written in its own cycle through the write rotation, the RAM can be
read in the next cycle, its registered output goes through the read rotation
into the engine input register, and the engine takes it one cycle later. The
sample and W reads of a band share the address. W in the RAM is never
cleared, because the first half-iteration reads it as 0.

Each of these RAMs, and each quarter of an output plane, sits behind
``msn_sd_ram_group``, which registers the enables and addresses for its own
6 to 16 macros. No cell then drives the control pins of more than one group.
The decoder therefore presents these controls a cycle ahead. The buffers take
the issue of the schedule before its register, and the write-back and the
output planes take the preceding stage of the issue pipeline. The latency and
the cycle of every read and write-back are unchanged.

The fill is the exception, because a beat arrives in the same cycle as its
enable and address. The buffers register the beat and write it a cycle later.
The reads of a block start long after its last beat, and a buffer reused
behind the last reads of the old block is filled at least one band behind
them, so no read sees the extra cycle. The assertion ``a_fill_not_read``
checks that no fill meets a read of the same tile. The macros stay idle in
every cycle of a reset.

Schedule
--------

The schedule (``msn_sd_dec_schedule``) ticks once per period, 24 cycles after
each frame start and never less than 112 cycles after the previous tick, or
80 cycles when the new block of the previous period was passed on undecoded.
At a tick the block decoded as the new block becomes the old one, and the block
that has completed becomes the new one. The six 16-cycle slots alternate
between the two blocks:

.. list-table::
   :header-rows: 1
   :widths: 12 16 16 16 40

   * - Slot
     - Phases
     - Block
     - Half-iteration
     - Lines
   * - 0
     - 0 to 15
     - old
     - 3
     - rows
   * - 1
     - 16 to 31
     - new
     - 0
     - columns
   * - 2
     - 32 to 47
     - old
     - 4
     - columns
   * - 3
     - 48 to 63
     - new
     - 1
     - rows
   * - 4
     - 64 to 79
     - old
     - 5
     - rows, decisions to the output buffer
   * - 5
     - 80 to 95
     - new
     - 2
     - columns

Phase p is the p-th cycle after the tick (half-iterations counted from 0 as in
``msn_sd_engine``). An issue is registered, reads the buffers in phase p + 1,
enters the engines in phase p + 3 and is written back in phase p + 17. The
last band of slot 5 is written back in phase 112, and slot 0 of the next
period reads in its phase 1, so 112 cycles between ticks are enough. Inside a
period a block's half-iterations are 32 cycles apart, which leaves the 2-cycle
turnaround with no gap, as worked out under "Engine count". The old block
reads its buffer for the last time in slot 4, band k in phase 65 + k, and
writes nothing back. A block fills its buffer two beats per band and at most
one beat per cycle, and a beat is written a cycle after it arrives, so a block
whose first beat comes in phase 65 or later fills the old block's buffer
behind those reads. The buffer therefore counts as free from phase 65, that
is 90 cycles after the frame start that opened the period. The old block's
decode flag is kept apart in the schedule, because the new fill rewrites the
block information of the buffer.

The buffer roles are a fill buffer, a complete block waiting for its tick, the
new block and the old block. A first beat takes the lowest free buffer.

A block flagged as overrun keeps its buffer and its two periods, so it leaves
in order and at the normal time, but it issues only the 16 row reads of its
last slot, which copy its hard bits to the output buffer. Nothing of it enters
the engines or is written back. After a period whose new block was passed,
the next tick therefore needs only the old block's last issue, in phase 79,
and may come 80 cycles after the previous one.

This keeps the decoder in step with a line at full rate, where frame starts
are 102 or 103 cycles apart and every block after the first of a burst is
passed. A tick is held back only behind a decoded new block, by 112 cycles
minus the spacing of the next frame start, so at most 10 cycles after the
first frame of a burst and 20 after the second. The tick after a passed block
is on time again, because 80 cycles plus that hold-back stay within 102. The
worst case for the buffers is two decoded blocks followed by frame starts
102 cycles apart. The first beat of block n then needs the buffer of block
n-3, which is free from cycle t(n-2) + 66 with t(n-2) at most f(n-1) + 44,
that is from f(n) + 8. The first beat comes no earlier than f(n) + 9
(assertion ``a_first_beat_late``), one cycle later. At the SD top the
deframer delivers it 9 cycles after the frame start at the earliest, over
every test of ``make top-sd``. Every first beat
is taken (``a_block_taken``), and a block never completes while the one
before it still waits for its tick (``a_complete_at_tick``), because its last
beat comes at least 64 cycles after its frame start (``a_last_beat_late``),
and the tick of the block before it at most 44 cycles after that frame start.
Before a tick the old block has always finished
its reads (``a_tick_after_old_reads``).

Output buffer
-------------

The output unit (``msn_sd_dec_output``) has two slots, each with a decision
plane and a hard-bit plane of 16 bands of 4,096 bits. The old block claims a
slot at the start of its last half-iteration. The hard bits of each row band
are written as the band enters the engines, and the decisions 14 cycles later
as it leaves them, so the sample buffer is free after phase 80 while the
output still needs h for the counts.

The check unit (``msn_sd_dec_check``) computes S1, S3 and P of every decided
row as it is written, and runs the 256 column syndromes by Horner's rule over
the 16 bands (multiply by alpha^16 or alpha^48 per band, a fixed XOR map).
Row 255 is left out of the column S1 and S3. The flag is ready in phase 98,
before the first beat can leave.

The output reads one band word every two beats. The beat data, and the
corrected ones and zeros of the beat as popcounts of ``h AND NOT D`` and
``D AND NOT h``, go through three register stages (32-bit groups, eight
partial sums, total), so a beat leaves 5 cycles after the read starts. An
overrun block leaves its hard-bit plane and counts nothing.

Latency
-------

The first beat of block n leaves in cycle max(f(n) + 416, t(n+1) + 105),
where f(n) is its frame start at the decoder and t(n+1) the tick of the
period in which it is the old block. The second term is the decode: the last
band of half-iteration 5 leaves the engines in phase 96 of that period, the
check flag is stored in phase 99, and the read starts in phase 99 or later.
With t(n+1) = f(n+2) + 24 it equals f(n+2) + 129.

The first term fixes the latency on a regular line. We chose 416 = 287 + 129,
so the first term wins while two frames take at most 287 cycles, which
covers every line from 124 to 143 cycles per frame, the 200 Gb/s pace with the
jitter of its valid pattern, and a full-rate burst, where two frames take at
least 204 cycles and a tick is held back by at most 20. At 124 cycles per
frame the first term has 39 cycles of margin. The output slot of block n is
reused by block n+2, whose claim comes at least 88 cycles after f(n+4), that
is 496 cycles after f(n), when block n has left. Output blocks are at least
102 cycles apart, so the 32 beats of a block leave 70 idle cycles before the
next.

The decoder adds 416 cycles after the frame start. The aligner delay ahead of
it and the egress after it come on top, and the total must stay within three
periods of 124 cycles plus 256, that is 628 cycles, which leaves 212 cycles for
them.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Store
     - Bits
     - Instances
     - Kind
   * - samples
     - 589,824
     - 32 of 48 x 384
     - ``msn_ram_1r1w``
   * - extrinsic W
     - 983,040
     - 16 of 48 x 1,280
     - ``msn_ram_1r1w``
   * - output decisions and hard bits
     - 262,144
     - 2 of 32 x 4,096
     - ``msn_ram_1r1w``
   * - engine input register
     - 32,768
     - 
     - flops
   * - column syndromes, output pipeline
     - about 11,000
     - 
     - flops

The soft buffers hold 1.5 Mbit (1,572,864 bits) and the output buffer
256 kbit. With ``MSN_ASAP7_MACROS`` the wrapper tiles each RAM on
fakeregfile_128x64 macros: 192 for the samples, 320 for W and 128 for the
output, 640 in all. The macros are 128 words deep and our RAMs 48 or 32, so
only 35% of the macro bits are used. A register file of 64 words or a
banking with deeper words would cut this, and layout has not been tried.

Verification
------------

The unit testbench ``tb_msn_sd_engine`` streams lines that
``dv/model/gen_sd_engine_vectors.py`` writes from the decoder model's line
decode (``decode_lines``) and compares every extrinsic value and decision, and
the latency of every line. The vectors contain:

* lines of blocks sent at Eb/N0 of 3.0, 4.0, 4.35, 5.0 and 6.0 dB, in all six
  half-iterations, with the extrinsic values of the block's own earlier
  half-iterations;
* lines with random samples and random extrinsic values in random
  half-iterations;
* lines with one or two reliability levels, so reliabilities tie at the
  fourth least reliable position;
* lines where no test pattern decodes;
* the all-zero line, the all-one codeword at full reliability, and a line
  whose only doubtful position is the parity position, in every
  half-iteration.

The writer stops with an error when a class is missing. The testbench runs at
full rate for a while, then with random gaps, and applies a reset with the
pipeline full. Lines lost in the reset are sent again, and a line is offered in
the first cycle after each reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - ``tb_msn_sd_engine``, seeds 1 to 5
     - pass, 1,794 lines each, 11 to 13 of them sent again after the reset
   * - Verilator ``-Wall`` and slang lint of ``msn_sd_engine`` and
       ``msn_sd_encoder`` with ``rtl/msn_fec_sd.f``
     - clean
   * - Yosys elaboration of ``msn_sd_engine`` (``proc``, ``flatten``,
       ``check -assert``, no latch)
     - clean, 150,824 word-level cells
   * - Yosys ``synth -flatten`` of ``msn_sd_engine`` to generic gates
     - 483,275 cells, of which 30,863 are flops

The decoder testbench ``tb_msn_sd_decoder`` sends blocks that
``dv/model/gen_sd_decoder_vectors.py`` writes with the decoder model
(``decode_block``) from the soft channel at Eb/N0 of 6.0, 4.5 and 3.5 dB. The
model decodes every block at 6.0 and 4.5 dB and none at 3.5 dB, and the writer
stops with an error when either class is missing. A block is sent as 32
beats at random cycles inside its frame, and the run contains:

* the frame starts of the model's schedule (``schedule``) from the reset on:
  6 frames at the 200 Gb/s pace, 20 at full line rate and 12 at the pace,
  where the model gives for every block whether it is passed and the cycle of
  its first output beat;
* 12 frames 124 cycles apart and 12 at the 200 Gb/s pace (127, 127 and 126
  cycles);
* a frame start 110 cycles after the one before, whose block must leave with
  its hard decisions, uncorrectable and with no corrections;
* two frames 124 cycles apart, then 20 frames at full line rate (102 and 103
  cycles) and six at 124 cycles, so 20 blocks are passed and the ticks are
  held back by up to 19 cycles;
* a loss 60 cycles into a frame whose block is cut, and a new lock 720 cycles
  later;
* an RX soft reset of 16 cycles under traffic, with a frame start in the first
  cycle after it;
* a loss at the end, so the last blocks leave on the flywheel.

The first beat of a block comes 9 cycles after its frame start in frames after
an overrun or shorter than 124 cycles, and at a random later cycle otherwise,
and the last beat comes at the end of the frame. Every beat is compared with
the model's decoded block, or with the hard decisions where the frame start
is an overrun, with its sideband, header error flag and stamp. The counts are
summed per block, every overrun must be flagged in the cycle of its frame
start, every block must leave exactly 416 cycles after its frame start, and
the blocks of the model's schedule in the cycle the model gives.
Blocks whose output would end after the soft reset may leave or not, and
every other block must leave once.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Result
   * - ``tb_msn_sd_decoder``, seeds 1 to 3
     - pass, 122 blocks each (69 uncorrectable, 41 of them overruns), every
       latency 416 cycles and the model's in its schedule
   * - Verilator ``-Wall`` and slang lint of ``msn_sd_decoder`` and its units
       with ``rtl/msn_fec_sd.f``
     - clean for every unit, and for the whole decoder and the SD top with
       the engine verilated as a hierarchical block (``make lint``)
   * - Yosys elaboration (``proc``, ``flatten``, ``check -assert``, no latch)
       of ``msn_sd_dec_buffers``, ``msn_sd_dec_schedule`` and
       ``msn_sd_dec_output``
     - clean
   * - Yosys elaboration of ``msn_fec_sd`` flattened, with the 16 engines as
       black boxes, and of the engine on its own (``make elab``)
     - clean, 83 s and 1.8 GB for the SD top

