Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults that they could show. A second reading of the plan found five more
cases (R2 rows), specifying the receive mode change found one more (R3-1),
a read of the landed HD decoder found the R4 rows, and the DR-1 stress test
found R5-1. The table keeps each failing case, its severity, the fix now in
the specification and the test or run that covers it. "Not built yet" names
the unit that will carry the test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - m = 256, W = 5, 3 passes: a pass is 16 slots but the engine pipeline is
       about 20 cycles, so a component is read again before its first commit
       lands and the same bits are flipped back.
     - serious
     - Each decode records the positions committed into its component from
       its read cycle to its commit and is dropped on a match or on more than
       two. L_D is 16.
     - Not built yet (HD decoder): top-level test at m = 256, W = 5, 3 passes
       with E = 64; unit test of the drop rule.
   * - DR-2
     - A crossing commit into a component read in the same cycle sets and
       clears one flag together, and one flag cannot guard two decodes of one
       component.
     - serious
     - The record is per decode and includes the read cycle.
     - Not built yet (HD decoder): directed row/column same-bit test in
       neighbouring slots and in the same-cycle read case; assertion on the
       record.
   * - DR-3
     - In the worst mode a flip-plane bank takes a read-modify-write in 48 of
       51 cycles plus output reads, more than one read and one write port
       allow.
     - serious
     - Banks by index mod 128, valid bits in flops instead of SRAM clears,
       a port table per bank.
     - ``tb_msn_hd_window`` carries the bank-port assertion. It was run by
       hand at E = 64 with the commit patterns of the worst legal
       configuration of every m (m = 256 W 7/2, 320 W 5/4, 384 W 7/3, 448
       W 8/3, 512 W 6/5) at their zero-slack start phases, and CI runs it at
       E = 16. Every top-level decoder test runs with the assertion on.
   * - DR-4
     - Column flips stored as whole columns cannot leave in row order without
       an m x m buffer.
     - serious
     - 64 x 64 column-flip tiles and a double-buffered 64-row band.
     - ``tb_msn_hd_window``: flips in every tile of both planes and every
       band position, output checked against a behavioural window.
   * - DR-5
     - Output at the period boundary cannot wait for late commits, and a late
       commit lands in the arriving block as a phantom flip.
     - serious
     - W + 1 block slots, output at a fixed offset after ceil(W x T) from the
       block's own frame start, flips addressed by physical slot.
     - ``tb_msn_hd_syndrome_store`` checks the stored-syndrome invariant
       every cycle under random ingest and commits. The scenario at m = 320,
       W = 5, 4 passes waits for the scheduler.
   * - DR-6
     - SD with two buffers must run six dependent half-iterations in one
       period.
     - serious
     - Three soft buffers, two blocks decoded in alternation, at least 13
       decodes per cycle.
     - Not built yet (SD decoder): 200 Gb/s test over 20 frames.
   * - DR-7
     - A mode change from m = 512 to m = 256 leaves about 933 client words
       with nowhere to go.
     - serious
     - Eight drain frames with a countdown, the receiver switches on two
       agreeing countdown headers, tready holds the client.
     - ``tx_backpressure`` checks the drain on the transmit line with
       ``check_tx.py``. ``tb_msn_rx_deframer`` checks the receive switch on
       agreeing countdown headers. A looped mode change at the top level is
       not built yet.
   * - DR-8
     - A mode taken from one CRC-protected header fails lock at high error
       rates and causes spurious mode changes.
     - serious
     - Presync checks all five frame lengths, header fields carry a 3-error
       correcting code, mode changes only by countdown.
     - Header code: ``test_model.py``, ``check_tx.py`` and
       ``tb_msn_rx_deframer``. Lock time: ``rx_lock_*`` (at most 1.15 frames)
       and ``tb_msn_rx_aligner``. Header errors: ``rx_case_hdr_err``. The
       lock test at the highest test error rate waits for the decoder tests.
   * - DR-9
     - C = min(level, S) exceeds what the egress drains after a line stall.
     - serious
     - C = min(level, S, C_max), PRBS fills C_max slots.
     - ``tx_stall`` (500-cycle line stall, every C checked against C_max by
       ``check_tx.py``), ``tx_prbs``.
   * - DR-10
     - After a slip, blocks from before the loss and after the relock form a
       pair and miscorrect.
     - serious
     - A pair needs consecutive indices and no loss between; the period timer
       flywheels; W applies only to an empty window.
     - Not built yet (HD decoder): bit slip with blocks in the window.
   * - DR-11
     - Dropping a whole decode on any crossing hit drops most of a sweep near
       threshold.
     - minor
     - Drop only on a position match.
     - Not built yet (HD decoder): drop rate reported by the throughput test.
   * - DR-12
     - A tolerance of 3 errors gives a false loss of frame about every 1.2 s
       at a BER of 2e-2.
     - minor
     - Tolerance register, 6 by default.
     - Register reset value in ``regs_reset``. ``make longrun`` (outside CI)
       ran 50,000 frames at m = 256 with TOL = 6 at 1e-4, the highest error
       rate of the test list, and again at 2e-2, with no loss of frame. The
       test plan (Long run) gives the figures and what a run of this length
       cannot show.
   * - DR-13
     - Output tied to the next frame start varies by one cycle.
     - minor
     - Output anchored to the block's own frame start.
     - Not built yet (HD decoder): latency checked on every frame.
   * - DR-14
     - An SD line at full rate delivers frames faster than the decoder.
     - minor
     - Minimum SD frame spacing of 124 cycles, overrun counted and the block
       passed undecoded.
     - Not built yet (SD decoder): overrun test.
   * - R2-1
     - m = 256, t = 4 at a BER of 5e-3: a header with four errors leaves its
       frame without an index, so neither neighbouring pair forms and the
       block is output with hundreds of raw errors.
     - serious
     - While alignment holds, an undecodable header's index, mode and chain
       are predicted and its pairs are kept. A chain breaks only on a decoded
       contradiction that the next header confirms.
     - Rule in the specification. The deframer predicts the fields
       (``tb_msn_rx_deframer``, ``rx_case_hdr_err``). Keeping the pairs is
       not built yet (scheduler).
   * - R2-2
     - W = 7, 2 passes changed to W = 5, 3 passes: passes apply at once but W
       waits for an empty window, so three passes run over six pairs and
       overflow the period.
     - serious
     - A commit that changes W holds its passes too, and both apply together
       once the window is empty.
     - Rule in the specification. Not built yet (scheduler): directed commit
       test with ``STATUS.RX_CFG_WAIT``.
   * - R2-3
     - The first block of a chain never gets row decoding, because its
       all-zero predecessor is never received.
     - serious
     - A chain-start block forms a pair with a virtual all-zero predecessor;
       a position found in the zero half fails the decode.
     - Rule in the specification. The engine input ``i_zero_column`` carries
       it (``tb_msn_hd_engine``). Not built yet (scheduler): three errors in
       one column of a chain-start block corrected.
   * - R2-4
     - After a loss at m = 512, a relock at m = 256 lets new blocks overwrite
       old blocks that have not left the window.
     - serious
     - After a loss no new block enters until the last pre-loss block has
       left; window and timer restart at the next frame start, skipped frames
       are counted.
     - Rule in the specification. Not built yet (scheduler): far-end reset
       into a shorter mode.
   * - R2-5
     - A second transmit commit during a drain announces one mode in the
       first half of the countdown and another in the second half.
     - serious
     - A commit during a drain stays pending until the first frame of the
       new mode has been sent, shown in ``STATUS.TX_COMMIT_PENDING``.
     - ``tx_backpressure`` (commit during a drain, checked by
       ``check_tx.py``) and the frame builder unit test.
   * - R3-1
     - A t change at one m with fewer than two drain headers decoded: the
       alignment holds, every new-mode header is a header error and the
       receiver stays in the old mode for good.
     - serious
     - One decoded drain header and a decoded first header of its
       ``next_mode`` with ``chain_start`` make a normal switch. Otherwise two
       decoded headers of adjacent frames with the same new mode switch at
       the second, which is not paired with its predecessor. Old blocks still
       in the window are discarded like drain blocks.
     - ``tb_msn_rx_deframer`` (one drain header left at each drain value, with
       the first new header decoded or lost, none left, one lost, and a
       far-end restart into another t). Top level: ``rx_mode_lost_countdown``,
       not written yet.
   * - R4-1
     - t rises at one m and W + 1 or more new frames pass without two
       adjacent decoded headers. The new-mode blocks that leave before the
       switch are read in the old layout, and a t = 3 or t = 4 codeword is
       also a t = 2 codeword, so such a block can leave with wrong words and
       no ``o_rx_tuser``.
     - serious (data corruption)
     - Every output block whose own header was a header error is
       uncorrectable whatever its syndromes (``o_rx_tuser``, one count in
       ``CNT_UNCORR``). The scheduler takes the mark from the block's header
       error flag.
     - ``tb_msn_hd_scheduler`` (one frame in eight with a header error, mark
       checked at every output start). Top level: ``rx_mode_t_rise``.
   * - R4-2
     - The first header of a new mode is split over two line words with a
       long gap between them. The header decision comes after the old
       window's next output has started, which cannot be taken back, and
       ``a_switch_before_output`` fires.
     - serious
     - The deframer flags every header decision (13 cycles after the line
       word that ends the header), and the scheduler holds block 0 of a
       period opened by a frame start until that frame's decision. The old
       window ends at c(n) + D_P, or at the decision when that comes later
       than three cycles before c(n) + D_P. The assertion now checks that no
       output has started since the frame start.
     - ``tb_msn_rx_deframer`` checks the decision cycle of 2,199 headers,
       with and without line gaps. ``tb_msn_hd_scheduler`` (scenario
       ``split_header``: gaps of 50 and 60 cycles inside a header of the same
       mode and inside the first header of a new t, outputs and discards
       against the testbench's schedule). Top level:
       ``rx_mode_split_header``, ``rx_mode_gap``.
   * - R4-3
     - A loss declared after the deframer's header decision would let the
       block of the loss frame through.
     - minor
     - The frame at which a loss is declared delivers no block and counts
       nothing. The loss is flagged with the word that ends the alignment
       word, so it always reaches the deframer before that frame's header
       decision. ``a_loss_before_decision`` checks it.
     - ``tb_msn_rx_deframer`` (loss two words after a frame start). Top
       level: ``rx_case_loss_block``, ``rx_case_loss5``.
   * - R4-4
     - Unchecked contracts: the window store has no read-modify-write
       forwarding, ``LATENCY`` takes the payload count one cycle after
       ``o_block_out``, and crossings into an entry cleared by a chain
       restart are dropped for L_D + 2 cycles.
     - minor
     - Assertion ``flip_word_spacing_a`` in the window store on its commit
       inputs, assertions ``a_count_after_block_out`` and ``a_count_held`` in
       the egress, where the count is loaded, and a restart span in the
       syndrome store testbench. The engine array's
       flush, timed with a 30% input budget, is the RX soft reset flop of the
       register block, wired through ports only, so it is high in every
       cycle in which the receive path is held.
     - ``tb_msn_hd_window``, ``tb_msn_rx_egress``,
       ``tb_msn_hd_syndrome_store`` (restart crossings dropped in every cycle
       of the span, stored syndromes against the testbench's recomputation)
       and every top-level decoder test.
   * - R5-1
     - A row decode of pair k and a column decode of pair k+1 both find the
       error at bit b within L_D cycles of each other. The first commits b,
       and the second, which holds b among its own positions and in its
       record, is dropped whole, so its other corrections wait for the next
       pass. ``dec_dr1_256_4`` (m = 256, W = 5, three passes at 6e-3, E = 64)
       drops 46% of its decodes this way.
     - serious
     - A decode whose recorded positions are all its own commits only the
       positions that are not recorded. A position recorded twice counts as
       unchanged. A recorded position that is not its own, or more than two
       recordings, still drop the decode. The engine array masks the commit
       per position at the decision cycle, and only drops count in
       ``CNT_DECODE_DROP``.
     - ``tb_msn_hd_engine_array``: the DR-2 claim in both orders and in the
       same-cycle read, each with one more own flip that commits alone,
       repeats of one component with and without a discard, a recording that
       is not its own, and the decision driven directly with doubles and a
       third recording after a double. Assertion ``a_commit_unchanged``.
       Top level: ``dec_dr1_256_4``, ``dec_dr2_flight``, ``dec_dr2_same``
       at E = 64, not run yet with this rule.
