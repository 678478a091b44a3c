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
flip vectors of 256 bits. An engine has 30,863 flops after synthesis, and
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
