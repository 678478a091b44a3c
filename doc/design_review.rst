Design review
=============

The plan was reviewed before design work with only the requirements and the
plan at hand. Concrete cases were worked through it, and only faults that a
case could show were kept (DR rows). Later rows came from a second reading of
the plan (R2), the specification of the receive mode change (R3-1), a reading
of the HD decoder in the receive path (R4), the DR-1 stress test (R5-1), a
long burst at full SD line rate (R6-1) and synthesis of the syndrome store
(R6-2 and R6-3).

Each row gives the failing case, its severity, the fix and the tests or runs
that reach it. Where part of a case is reached by no test, the row says so.
Every HD top-level test runs at the product size of 64 engines. The test plan
gives the make target that runs each named test, and the known issues name
any test that fails.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - At m = 256, W = 5 and three passes, a pass is 16 slots but the engine
       pipeline is about 20 cycles, so a component is read again before its
       first commit lands and the same bits are flipped back.
     - serious
     - Each decode records the positions committed into its component from
       its read cycle to its commit and is dropped on a match or on more than
       two. L_D is 16.
     - ``dec_dr1_256_4`` (m = 256, t = 4, W = 5, three passes, E = 64, line
       errors at 6e-3, output against the decoder model).
       ``tb_msn_hd_engine_array`` repeats one component while its first
       decode is in flight and drops a decode with more than two recordings,
       in one commit and over two.
   * - DR-2
     - A crossing commit into a component read in the same cycle sets and
       clears one flag together, and one flag cannot guard two decodes of one
       component.
     - serious
     - The record is per decode and includes the read cycle.
     - ``dec_dr2_flight`` and ``dec_dr2_same`` (E = 64, directed patterns
       against the decoder model). ``tb_msn_hd_engine_array`` drives the row
       and column claim in neighbouring slots in both orders, with the second
       read in the commit cycle of the first and one cycle later. The record
       carries assertions ``a_count_grows``, ``a_kept_positions_stay`` and
       ``a_distinct_in_one_commit``, and the engine array
       ``a_record_keeps_growing``.
   * - DR-3
     - In the worst mode a flip-plane bank takes a read-modify-write in 48 of
       51 cycles plus output reads, more than one read and one write port
       allow.
     - serious
     - Banks by index mod 128, valid bits in flops instead of SRAM clears,
       and a port table per bank.
     - ``tb_msn_hd_window`` carries the bank-port assertion. CI runs it at
       E = 64 with the commit patterns of the worst legal configuration of
       every m (m = 256 W 7/2, 320 W 5/4, 384 W 7/3, 448 W 8/3, 512 W 6/5)
       at their zero-slack start phases, and again at E = 16. Every
       top-level decoder test runs with the assertion on.
   * - DR-4
     - Column flips stored as whole columns cannot leave in row order without
       an m x m buffer.
     - serious
     - 64 x 64 column-flip tiles and a double-buffered 64-row band.
     - ``tb_msn_hd_window`` flips bits in every tile of both planes and every
       band position and checks the output against a behavioural window.
   * - DR-5
     - Output at the period boundary cannot wait for late commits, and a late
       commit lands in the arriving block as a phantom flip.
     - serious
     - W + 1 block slots, output at a fixed offset after ceil(W x T) from the
       block's own frame start, flips addressed by physical slot.
     - ``tb_msn_hd_syndrome_store`` checks the stored-syndrome invariant
       every cycle under random ingest and commits. ``dec_dr5_320_3``
       (m = 320, W = 5, four passes, E = 64) runs the invariant checker on the
       whole window (``+synd_check``). ``tb_msn_hd_scheduler`` checks the
       output start of every block. ``make formal`` proves the
       store against a running syndrome sum at GF(2^4), m = 6 and 8.
   * - DR-6
     - SD with two buffers must run six dependent half-iterations in one
       period.
     - serious
     - Three soft buffers, two blocks decoded in alternation, at least 13
       decodes per cycle.
     - ``sd_rate_200g`` (20 frames at 200 Gb/s), ``sd_pace124`` (frames 124
       cycles apart) and ``sd_dec_*`` (100 frames against the SD receive
       model). ``tb_msn_sd_decoder`` runs frames 124 cycles apart and at the
       126.7-cycle pace and checks every block and its fixed latency, on three
       seeds.
   * - DR-7
     - A mode change from m = 512 to m = 256 leaves about 933 client words
       with nowhere to go.
     - serious
     - Eight drain frames carry a countdown. The receiver switches on two
       agreeing countdown headers, and tready holds the client.
     - ``tx_backpressure`` changes m = 512 to m = 256 and checks the drain and
       the bound on the ``o_tx_tready`` hold. ``tb_msn_rx_deframer`` checks
       the receive switch on agreeing countdown headers, and ``rx_mode_gap``
       receives a normal countdown at the top level. The looped mode changes
       (``irq``, ``rx_cfg_traffic``) change t at one m, and
       ``rx_mode_loop_512_256`` loops back a change from m = 512 to m = 256
       under 400 Gb/s of traffic at 1e-4 and checks one receive switch
       without a loss, the client hold within the drain, and every word, mark
       and counter against the decoder model.
   * - DR-8
     - A mode taken from one CRC-protected header fails lock at high error
       rates and causes spurious mode changes.
     - serious
     - Presync checks all five frame lengths. The header fields carry a code
       that corrects three errors, and the mode changes only by countdown.
     - ``test_model.py``, ``check_tx.py`` and ``tb_msn_rx_deframer`` check
       the header code, ``rx_lock_*`` (at most 1.15 frames) and
       ``tb_msn_rx_aligner`` the lock time, and ``rx_case_hdr_err`` header
       errors. Every decoder loopback must lock within six frames and 2,000
       cycles under line errors, at up to 6e-3 in ``make test`` and 1.2e-2 in
       ``make test-dec-full``, and ``make longrun`` kept lock at 2e-2. The
       lock time is measured on clean lines only.
   * - DR-9
     - C = min(level, S) exceeds what the egress drains after a line stall.
     - serious
     - C = min(level, S, C_max), and the PRBS payload fills C_max slots.
     - ``tx_stall`` (500-cycle line stall, every C checked against C_max by
       ``check_tx.py``), ``tx_prbs``.
   * - DR-10
     - After a slip, blocks from before the loss and after the relock form a
       pair and miscorrect.
     - serious
     - A pair needs consecutive indices and no loss between them. The period
       timer flywheels, and W applies only to an empty window.
     - ``dec_dr10_slip`` (a 3-bit slip at m = 256 with blocks in the window,
       output and counters against the decoder model). ``tb_msn_hd_scheduler``
       checks pair existence and the flywheel across a loss
       (``m512_w7_loss``, ``m256_w5_loss``) and a W change held until the
       window is empty (``mode_change``).
   * - DR-11
     - Dropping a whole decode on any crossing hit drops most of a sweep near
       threshold.
     - minor
     - Drop only on a position match.
     - ``tb_msn_hd_engine_array`` reports the drop rate in pass order and in
       a random slot order. ``check_dec.py`` prints the drop rate of every
       decoder test, ``rx_rate_*`` included, and compares
       ``CNT_DECODE_DROP`` with the model.
   * - DR-12
     - A tolerance of 3 errors gives a false loss of frame about every 1.2 s
       at a BER of 2e-2.
     - minor
     - A tolerance register, 6 by default.
     - Register reset value in ``regs_reset``. ``make longrun`` (outside CI)
       ran 50,000 frames at m = 256 with TOL = 6 at 1e-4, the rate of
       ``rx_loopback_ber``, and again at 2e-2, with no loss of frame. The
       test plan (Long run) gives the figures and what a run of this length
       cannot show.
   * - DR-13
     - Output tied to the next frame start varies by one cycle.
     - minor
     - Output anchored to the block's own frame start.
     - ``rx_latency``, ``rx_latency_256_4`` and ``rx_rate_*`` (every mode at
       E = 64) check the same latency on every frame and ``LATENCY``.
       ``check_dec.py`` checks the delay from output start to first word for
       every decoder test on a line without gaps. ``tb_msn_hd_scheduler``
       checks the output start against the block's line arrival.
   * - DR-14
     - An SD line at full rate delivers frames faster than the decoder.
     - minor
     - The SD frame spacing has a minimum of 124 cycles. An overrun is counted
       and its block passed undecoded.
     - ``sd_overrun`` (three frames at full line rate, ``CNT_SD_OVERRUN`` and
       the undecoded blocks marked, against the model) and ``sd_pace124``.
       ``tb_msn_sd_decoder`` has one overrun at a 110-cycle spacing.
   * - R2-1
     - At m = 256, t = 4 and a BER of 5e-3, a header with four errors leaves
       its frame without an index, so neither neighbouring pair forms and the
       block is output with hundreds of raw errors.
     - serious
     - While alignment holds, an undecodable header's index, mode and chain
       are predicted and its pairs are kept. A chain breaks only on a decoded
       contradiction that the next header confirms.
     - The deframer predicts the fields (``tb_msn_rx_deframer``,
       ``rx_case_hdr_err``). ``tb_msn_hd_scheduler`` checks that the frames
       with a header error (one in eight) keep their pairs, and
       ``rx_case_hdr_err`` checks five header errors at m = 256, t = 3 against
       the decoder model. ``rx_hdr_predict`` runs the case itself, with a
       four-error header at m = 256, t = 4 between blocks with errors at
       6e-3. Its block keeps both pairs, is corrected and leaves marked with
       the block before it, against the decoder model.
   * - R2-2
     - When W = 7 with two passes is changed to W = 5 with three, the passes
       apply at once but W waits for an empty window, so three passes run
       over six pairs and overflow the period.
     - serious
     - A commit that changes W holds its passes too, and both apply together
       once the window is empty.
     - ``tb_msn_hd_scheduler`` (scenario ``mode_change``, where W = 7 with
       two passes is changed to W = 5 with three at frame 8 and held until
       the mode change at frame 20, with ``RX_CFG_WAIT`` checked every
       cycle).
       ``rx_cfg_traffic`` commits a W change under traffic, checks that the
       old set stays active with ``STATUS.RX_CFG_WAIT`` set until the window
       is empty, and checks the output against the decoder model.
   * - R2-3
     - The first block of a chain never gets row decoding, because its
       all-zero predecessor is never received.
     - serious
     - A chain-start block forms a pair with a virtual all-zero predecessor,
       and a position found in the zero half fails the decode.
     - The engine input ``i_zero_column`` carries it (``tb_msn_hd_engine``).
       ``tb_msn_hd_scheduler`` checks the flag on the pairs of chain-start
       blocks. ``tb_msn_hd_engine_array`` decodes the rows of every
       chain-start block of its random chains and fails a decode that lands
       in the zero half. At the top level, ``rx_chain_start_rows`` puts three
       errors in column 5 of the first t = 2 block after a countdown at
       m = 256, which its rows correct, against the decoder model.
   * - R2-4
     - After a loss at m = 512, a relock at m = 256 lets new blocks overwrite
       old blocks that have not left the window.
     - serious
     - After a loss no new block enters until the last pre-loss block has
       left. The window and the timer restart at the next frame start, and
       skipped frames are counted.
     - ``tb_msn_hd_scheduler`` drops blocks after a loss until the window is
       empty and counts the skipped frames (``m512_w7_loss``,
       ``m256_w5_loss``). ``rx_case_loss_block`` and ``dec_dr10_slip`` check
       a loss with blocks in the window against the decoder model, each
       relocking in the same mode. ``rx_relock_shorter`` restarts the far end
       from m = 512 into m = 256 at W = 7 without a drain. The old blocks
       leave whole, the new blocks that arrive before the window has emptied
       are skipped, and words, marks and ``CNT_LOF_FRAMES`` match the
       decoder model.
   * - R2-5
     - A second transmit commit during a drain announces one mode in the
       first half of the countdown and another in the second half.
     - serious
     - A commit during a drain stays pending until the first frame of the
       new mode has been sent, shown in ``STATUS.TX_COMMIT_PENDING``.
     - ``tx_backpressure`` and ``tx_commit_frame`` (commit during a drain,
       checked by ``check_tx.py``), and ``tb_msn_frame_builder``.
   * - R3-1
     - t changes at one m and fewer than two drain headers are decoded. The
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
       far-end restart into another t). At the top level,
       ``rx_mode_lost_countdown`` switches by one drain header and by two
       adjacent headers, and ``rx_mode_t_rise`` runs the t change.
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
       checked at every output start) and, at the top level,
       ``rx_mode_t_rise``.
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
       than three cycles before c(n) + D_P. The assertion checks that no
       output has started since the frame start.
     - ``tb_msn_rx_deframer`` checks the decision cycle of 2,199 headers,
       with and without line gaps. ``tb_msn_hd_scheduler`` (scenario
       ``split_header``) puts gaps of 50 and 60 cycles inside a header of the
       same mode and inside the first header of a new t, and checks outputs
       and discards against the testbench's schedule. At the top level,
       ``rx_mode_split_header`` and ``rx_mode_gap``.
   * - R4-3
     - A loss declared after the deframer's header decision would let the
       block of the loss frame through.
     - minor
     - The frame at which a loss is declared delivers no block and counts
       nothing. The loss is flagged with the word that ends the alignment
       word, so it always reaches the deframer before that frame's header
       decision. ``a_loss_before_decision`` checks it.
     - ``tb_msn_rx_deframer`` (loss two words after a frame start) and, at
       the top level, ``rx_case_loss_block`` and ``rx_case_loss5``.
   * - R4-4
     - Three contracts were not checked. The window store has no
       read-modify-write forwarding, ``LATENCY`` takes the payload count one
       cycle after ``o_block_out``, and crossings into an entry cleared by a
       chain restart are dropped for L_D + 2 cycles.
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
   * - R4-5
     - A far-end restart into another t at one m, whose first frame has a
       header error (four header bit errors, or a decoded header of the new
       mode). The frame keeps the predicted chain, so the first new block
       pairs with the last old block, whose header is good. Decodes of that
       wrong pair can leave the old block as a wrong codeword with zero
       syndromes, and when the switch comes after it has left the window
       (more header errors among the next new frames) it leaves unmarked.
       A restart in the same mode has the same fault.
     - serious (data corruption)
     - A block is also uncorrectable when the next block pairs with it and
       had a header error. The flag is known before the pair is first
       decoded, so the mark needs no state beyond the block records and no
       timing. The scheduler takes it from the header error flag of the next
       block with the check of block 0, and ``a_mark_after_hdr_err`` checks
       it at every output start. Waiting for the next decoded header to show
       the restart would have kept most of these marks off, but needs
       another flag from the deframer and still has to mark when that
       header is late.
     - ``tb_msn_hd_scheduler`` (one frame in eight with a header error, the
       mark of the block before it checked at every output start). At the
       top level, ``rx_mode_restart_hdr_err`` changes m = 320 from t = 2 to
       t = 4 without a drain. The wrong pair's decodes leave six flipped bits
       in one row of the last old block with zero syndromes, and the switch
       comes after that block has left. Words and marks are checked against
       the decoder model and every unmarked word against the words sent.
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
     - ``tb_msn_hd_engine_array`` drives the DR-2 claim in both orders and
       in the same-cycle read, each with one more own flip that commits
       alone, repeats of one component with and without a discard, a
       recording that is not its own, and the decision driven directly with
       doubles and a third recording after a double, under the assertion
       ``a_commit_unchanged``. At the top level, ``dec_dr1_256_4``,
       ``dec_dr2_flight`` and ``dec_dr2_same`` at E = 64 match the decoder
       model bit for bit under this rule, and ``dec_dr1_256_4`` drops 3,805
       of 30,946 decodes (12%).
   * - R6-1
     - An SD line at full rate for more than three frames (frame starts 102
       or 103 cycles apart). Passed blocks kept the 112-cycle spacing of the
       ticks, so each tick fell 9 or 10 cycles further behind. From the
       fourth frame on a block found no free buffer at its first beat and
       was not taken, so the client lost it with no mark, and the
       specification did not say what happens.
     - serious (blocks lost without a mark)
     - A passed block runs no half-iteration, so the tick after its first
       period may come 80 cycles after the one before. The hold-back then
       stays within 20 cycles, every block finds a buffer, and every block,
       decoded or passed, leaves 416 cycles after its frame start. The
       specification states the earliest first and last beat of a block,
       and assertions ``a_block_taken``, ``a_complete_at_tick``,
       ``a_first_beat_late``, ``a_last_beat_late`` and
       ``a_tick_after_old_reads`` check the schedule.
     - ``tb_msn_sd_decoder`` (two decoded blocks, then 20 frames at 102 and
       103 cycles with the earliest first beats, then six at 124 cycles,
       every block and its latency against the model's decoded or hard
       output, and the model's schedule of a burst). At the top level,
       ``sd_overrun_long`` and ``sd_overrun_long_clean`` run on two seeds
       with 20 frame starts at full rate, then 24 at the 200 Gb/s pace, and
       check every block, mark and counter against the model.
   * - R6-2
     - The engine takes the logarithm of each error location to give its
       position, and the store's commit unit turned every position back into
       its four odd powers through 1,024 alpha-power tables (64 engines, four
       flips, four syndromes). The commit unit came to 1,606,750 cells and its
       timing run ran out of 7 GB, so the store had no timing figure with its
       commit paths.
     - serious (store not timed)
     - The engine returns the error location X = alpha^e of every position,
       zero for the extended parity bit, and the engine array carries it to
       the commit beside the position. The commit unit forms X^3, X^5 and X^7
       by squarings and three multiplies per flip in its input stage, so its
       own terms leave a register. L_D stays 16. Positions still feed the
       records, the window flips and the hit vectors. The row and column
       scales and the last group of a commit come from constant tables
       indexed by the mode select and the group, and each engine's flips
       decode their half and index from a mode value register of its own,
       so that no cell of the mode decode drives the whole unit.
     - ``tb_msn_hd_engine`` (element against alpha^(2m-2-b) from the
       testbench's field), ``tb_msn_hd_syndrome_store`` (unused flips carry
       a nonzero element), ``tb_msn_hd_engine_array`` and store assertion
       ``a_element_of_position``, ``make formal`` (store proof with the
       element as an input under contract) and the ``dec_`` tests at E = 64.
       ``make synth UNITS=msn_hd_synd_commit`` gives the commit unit 544,692
       cells and 711 ps of slack, and ``make synth
       UNITS=msn_hd_syndrome_store`` gives the whole store 537 ps after
       repair (60 ps before), with the block reset timed.
   * - R6-3
     - Every unit is timed on its own with 30% of the period on each port, so
       a path that crosses units is never timed with its real driver and
       load. The ready chain from the encoder through the frame builder into
       the ingress passes two units combinationally (about 1.1 ns added up
       from the unit reports), and the receive soft reset and flush leave one
       flop of the register block for about 118,000, 194,000 and 307,000
       flops of the engine array, syndrome store and window.
     - serious (timing of the tops unknown)
     - Partly fixed. The HD and SD encoder outputs and the frame builder's
       beat queue each end in a two-entry slice (``msn_beat_skid``) whose
       ready is a register, so the ready chain from the gearbox stops at the
       encoder. The receive reset reaches the HD engine array, syndrome
       store and window and each SD engine from a flop of its own in the
       decoder, so the register block drives only these flops and the
       smaller units, and each large fan-out has a full cycle. No cycle
       count of the specification changed. Each top is timed from its
       own netlist with every unit linked as its timing model, and port
       models carry combinational arcs, so the builder's ``i_head_valid`` to
       ``o_pop`` path and the decoder's reset and frame start paths to its
       counter outputs are timed end to end.
     - ``tx_*``, ``rx_srst``, ``rx_rate_*`` and the SD rate, transmit reset
       and commit tests, and ``make formal`` (beat slice). ``make synth
       BUILD_SD=1 UNITS=msn_fec_sd`` and ``make synth UNITS=msn_fec_hd``
       found no failing path with the block reset timed, with 978 ps (SD,
       ``o_pop`` into the ingress queue) and 833 ps (HD, the deframer's
       ``o_beat`` into the decoder) on the worst path between units.
