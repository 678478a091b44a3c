// Block bookkeeping of the HD decoder.
module msn_hd_sched_blocks
  import msn_pkg::*;
  import msn_hd_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // DEFRAMER BEATS
    input logic                     i_beat_valid,
    // Row, index and the uncorrectable flag go to the stores directly.
    // verilator lint_off UNUSEDSIGNAL
    input rx_beat_t                 i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     i_beat_hdr_err,
    input logic     [LATENCY_W-1:0] i_beat_stamp,
    input logic                     i_mode_notice,   // a decoded header switched the receive mode
    input mode_t                    i_notice_mode,

    // CONFIGURATION
    input logic [WINDOW_W-1:0]               i_cfg_window,
    input logic [   NUM_M-1:0][PASSES_W-1:0] i_cfg_passes,

    // TIMER
    input  logic   i_tick,
    input  logic   i_lost,
    input  timer_t i_since_frame,
    output logic   o_epoch_start,
    output logic   o_complete,

    // OUTPUT
    input logic      i_out_start,
    input win_slot_t i_out_slot,
    // verilator lint_off UNUSEDSIGNAL
    input logic      i_out_uncorrectable, // for the mark assertion only
    // verilator lint_on UNUSEDSIGNAL

    // INGEST
    output logic      o_ingest_valid,
    output win_slot_t o_ingest_slot,
    output pair_id_t  o_ingest_entry,
    output pair_id_t  o_ingest_next_entry,
    output logic      o_ingest_first,
    output logic      o_ingest_clear,       // the rows open a pair entry of their own
    output logic      o_ingest_busy,        // an accepted block has more beats to come
    output timer_t    o_ingest_age,         // cycles since that block's first beat

    // MODE CHANGE
    output logic      o_switch,       // the window of the old mode ends
    output logic      o_switch_now,   // at once, because its last period has already started
    output logic      o_discard,
    output win_slot_t o_discard_slot,

    // SETTINGS IN USE
    output logic  [WINDOW_W-1:0] o_window,
    output logic  [PASSES_W-1:0] o_passes,
    output mode_t                o_mode,
    output logic                 o_cfg_wait,
    output logic                 o_cfg_take,  // i_cfg_window and i_cfg_passes load in this cycle
    output logic                 o_cfg_idle,  // the window is empty and no block enters

    // PAIRS AND BLOCK 0
    output pair_info_t [WINDOW_MAX-1:0] o_pair_info,         // by pair k, one cycle behind the ages
    output logic                        o_block0_valid,      // block 0 of the period a tick opens
    output win_slot_t                   o_block0_slot,
    output timer_t                      o_block0_due,
    output logic                        o_block0_hdr_err,
    output logic                        o_block0_next_err,
    output logic       [ LATENCY_W-1:0] o_block0_stamp,
    output logic                        o_check_own_valid,
    output pair_id_t                    o_check_own_entry,
    output logic                        o_check_next_valid,
    output pair_id_t                    o_check_next_entry
);

  localparam window_time_table_t WINDOW_TIME = window_time_table();
  // The old window's last slots commit up to L_D cycles after it ends, and the window store
  // writes a commit three cycles after that, so discards wait until then.
  localparam int DISCARD_WAIT = TICK_LEAD + DECODE_LATENCY + 4;
  localparam int DISCARD_WAIT_W = $clog2(DISCARD_WAIT + 1);

  // STATE
  logic        [     WIN_SLOTS-1:0]                live_r;  // in the window, output not started
  block_meta_t [     WIN_SLOTS-1:0]                meta_r;
  timer_t      [     WIN_SLOTS-1:0]                due_r;  // cycles to the earliest output start
  logic        [     WIN_SLOTS-1:0][LATENCY_W-1:0] stamp_r;  // line cycle of the first block bit
  age_entry_t  [          AGES-1:0]                age_r;
  win_slot_t                                       alloc_slot_r;
  pair_id_t                                        alloc_entry_r;
  logic                                            in_block_r;
  win_slot_t                                       block_slot_r;
  pair_id_t                                        block_entry_r;
  timer_t                                          block_age_r;
  logic                                            chain_ok_r;  // last first beat was taken
  logic                                            complete_r;
  win_slot_t                                       complete_slot_r;
  logic        [      WINDOW_W-1:0]                window_r;
  logic        [         NUM_M-1:0][ PASSES_W-1:0] passes_r;
  mode_t                                           mode_r;
  mode_t                                           block_mode_r;
  timer_t                                          out_age_r;  // cycles since the last output start
  logic                                            switch_pending_r;
  mode_t                                           switch_mode_r;
  logic                                            switch_slot_valid_r;
  win_slot_t                                       switch_slot_r;  // first block of the new mode
  logic        [     WIN_SLOTS-1:0]                old_r;  // blocks of the window that ended
  logic        [     WIN_SLOTS-1:0]                discard_r;
  logic        [     WIN_SLOTS-1:0]                discard_pick;
  logic        [DISCARD_WAIT_W-1:0]                discard_wait_r;

  // ACCEPTANCE
  // After a loss a block enters only when the window is empty and its frame started no earlier
  // than the output of the last block. A block of another mode ends the window of the drain at
  // the tick that would open the drain's next period, and opens its own.
  logic                                            empty;
  logic                                            first_beat;
  logic                                            after_last_output;
  logic                                            take_first;
  logic                                            new_window;
  logic                                            notice_change;
  logic                                            beat_change;
  logic                                            mode_change;
  mode_t                                           change_mode;
  logic                                            new_mode_block;
  logic                                            switch_now;
  logic                                            switch;
  logic                                            linked;
  logic        [      WINDOW_W-1:0]                window_now;

  // The deframer's header decision names the new mode before the block's first beat, which on a
  // line with gaps can come after the old window's next output has started. Either event starts
  // the switch, and the first one wins.
  always_comb begin
    empty = live_r == '0;
    first_beat = i_beat_valid && i_beat.first && !i_srst;
    after_last_output = out_age_r >= i_since_frame + timer_t'(ALIGN_LATENCY);
    take_first = first_beat && (!i_lost || (empty && after_last_output));
    new_window = take_first && empty;
    notice_change = i_mode_notice && !i_srst && !i_lost && !empty && !switch_pending_r
        && i_notice_mode != mode_r;
    beat_change = take_first && !empty && !switch_pending_r && i_beat.mode != mode_r;
    mode_change = notice_change || beat_change;
    change_mode = beat_change ? i_beat.mode : i_notice_mode;
    new_mode_block = take_first && !empty
        && (beat_change || (switch_pending_r && i_beat.mode == switch_mode_r));
    switch_now = mode_change && i_since_frame >= timer_t'(FRAME_TO_TICK);
    switch = switch_now || (i_tick && switch_pending_r);
    linked = i_beat.linked && chain_ok_r && !new_window && !new_mode_block;
    window_now = (new_window || new_mode_block) ? i_cfg_window : window_r;
  end

  // INGEST
  always_comb begin
    o_ingest_valid = take_first || (i_beat_valid && !i_beat.first && in_block_r && !i_srst);
    o_ingest_first = first_beat;
    o_ingest_clear = !linked;
    if (first_beat) begin
      o_ingest_slot  = alloc_slot_r;
      o_ingest_entry = alloc_entry_r;
    end else begin
      o_ingest_slot  = block_slot_r;
      o_ingest_entry = block_entry_r;
    end
    o_ingest_next_entry = pair_id_next(o_ingest_entry);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      alloc_slot_r <= '0;
      alloc_entry_r <= '0;
      in_block_r <= 1'b0;
      block_slot_r <= '0;
      block_entry_r <= '0;
      block_age_r <= '0;
      chain_ok_r <= 1'b0;
      complete_r <= 1'b0;
      complete_slot_r <= '0;
      block_mode_r <= MODE_RESET;
    end else begin
      if (first_beat) chain_ok_r <= take_first;

      if (take_first) begin
        alloc_slot_r  <= win_slot_next(alloc_slot_r);
        alloc_entry_r <= pair_id_next(alloc_entry_r);
        block_slot_r  <= alloc_slot_r;
        block_entry_r <= alloc_entry_r;
        block_mode_r  <= i_beat.mode;
        block_age_r   <= timer_t'(1);
      end else if (block_age_r != '1) begin
        block_age_r <= block_age_r + 1'b1;
      end

      if (o_ingest_valid) in_block_r <= !i_beat.last;
      else if (first_beat) in_block_r <= 1'b0;

      // The complete block waits for the tick of its period. The end of a window drops it.
      if (o_ingest_valid && i_beat.last) begin
        complete_r <= 1'b1;
        complete_slot_r <= o_ingest_slot;
      end else if (i_tick || switch) begin
        complete_r <= 1'b0;
      end
    end
  end

  // BLOCK RECORDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      live_r <= '0;
      meta_r <= '0;
      due_r  <= '0;
    end else begin
      for (int s = 0; s < WIN_SLOTS; s++) begin
        if (due_r[s] != '0) due_r[s] <= due_r[s] - 1'b1;
      end

      live_r <= live_r & ~(o_discard ? discard_pick : '0)
          & ~(i_out_start ? WIN_SLOTS'(1) << i_out_slot : '0);

      if (take_first) begin
        live_r[alloc_slot_r] <= 1'b1;
        meta_r[alloc_slot_r] <= '{
            pair_exists: linked || i_beat.chain_start,
            zero_column: i_beat.chain_start && !linked,
            next_live: 1'b1,
            hdr_err: i_beat_hdr_err,
            entry: alloc_entry_r
        };
        due_r[alloc_slot_r] <= WINDOW_TIME[i_beat.mode.m_sel][window_now] + timer_t'(DUE_BASE)
            - i_since_frame;
        // The entry that held the predecessor's columns now holds these rows.
        if (!linked) meta_r[win_slot_prev(alloc_slot_r)].next_live <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_first) stamp_r[alloc_slot_r] <= i_beat_stamp;
  end

  // SETTINGS
  // W waits for an empty window and takes the passes with it. Passes alone apply at a tick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      window_r <= i_cfg_window;
      passes_r <= i_cfg_passes;
      mode_r <= MODE_RESET;
      out_age_r <= '1;
      switch_pending_r <= 1'b0;
      switch_mode_r <= MODE_RESET;
      switch_slot_valid_r <= 1'b0;
      switch_slot_r <= '0;
    end else begin
      if (new_window || switch || empty) begin
        window_r <= i_cfg_window;
        passes_r <= i_cfg_passes;
      end else if (i_tick && i_cfg_window == window_r) begin
        passes_r <= i_cfg_passes;
      end

      if (new_window) mode_r <= i_beat.mode;
      else if (switch_now) mode_r <= change_mode;
      else if (switch) mode_r <= switch_mode_r;

      if (mode_change && !switch_now) begin
        switch_pending_r <= 1'b1;
        switch_mode_r <= change_mode;
      end else if (switch) begin
        switch_pending_r <= 1'b0;
      end

      // A new block taken before the tick is in the window at the switch and must stay.
      if (switch) begin
        switch_slot_valid_r <= 1'b0;
      end else if (new_mode_block) begin
        switch_slot_valid_r <= 1'b1;
        switch_slot_r <= alloc_slot_r;
      end

      if (i_out_start) out_age_r <= timer_t'(1);
      else if (out_age_r != '1) out_age_r <= out_age_r + 1'b1;
    end
  end

  assign o_window = window_r;
  assign o_passes = passes_r[mode_r.m_sel];
  assign o_mode = mode_r;
  assign o_cfg_wait = i_cfg_window != window_r;
  assign o_cfg_take = i_srst || new_window || switch || empty;
  assign o_cfg_idle = i_srst || (empty && !new_window);

  // AGES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst || new_window || switch) begin
      age_r <= '0;
    end else if (i_tick) begin
      age_r[0] <= '{valid: complete_r, slot: complete_slot_r};
      for (int d = 1; d < AGES; d++) age_r[d] <= age_r[d-1];
    end
  end

  function automatic logic pair_exists(logic row_valid, logic paired, logic zero_column,
                                       logic column_valid);
    return row_valid && paired && (zero_column || column_valid);
  endfunction

  // PAIR TABLE
  // Pair k joins the columns of the block at age W - k and the rows of the block at age W - 1 - k.
  pair_info_t [WINDOW_MAX-1:0] pair_info;
  pair_info_t [WINDOW_MAX-1:0] pair_info_r;

  always_comb begin
    for (int k = 0; k < WINDOW_MAX; k++) begin
      age_entry_t row;
      logic       column_valid;
      logic       paired;
      logic       zero_column;
      pair_id_t   entry;
      row = '0;
      column_valid = 1'b0;
      for (int d = 0; d < AGES; d++) begin
        if (int'(window_r) - 1 - k == d) row = age_r[d];
        if (int'(window_r) - k == d) column_valid = age_r[d].valid;
      end
      paired = meta_r[row.slot].pair_exists;
      zero_column = meta_r[row.slot].zero_column;
      entry = meta_r[row.slot].entry;
      pair_info[k].exists = pair_exists(row.valid, paired, zero_column, column_valid);
      pair_info[k].zero_column = zero_column;
      pair_info[k].slot = row.slot;
      pair_info[k].prev_slot = win_slot_prev(row.slot);
      pair_info[k].entry = entry;
      pair_info[k].prev = pair_id_prev(entry);
      pair_info[k].prev_valid = 1'b0;
      pair_info[k].next = pair_id_next(entry);
      pair_info[k].next_valid = meta_r[row.slot].next_live;
    end
    // Column flips of pair 1 are discarded, so only later pairs cross into their predecessor. A
    // pair with the all-zero predecessor has no predecessor entry, although the block before it
    // may still pair with its own predecessor after a restart in the same mode.
    for (int k = 2; k < WINDOW_MAX; k++) begin
      pair_info[k].prev_valid = pair_info[k-1].exists && !pair_info[k].zero_column;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_info_r <= pair_info;
  end

  assign o_pair_info = pair_info_r;

  // BLOCK 0 OF THE NEXT PERIOD
  // Read before the shift: the new block 0 is at age W - 2 now.
  always_comb begin
    logic       first_valid;
    age_entry_t second;
    age_entry_t third;
    first_valid = 1'b0;
    second = '0;
    third = '0;
    for (int d = 0; d < AGES; d++) begin
      if (int'(window_r) - 1 == d) first_valid = age_r[d].valid;
      if (int'(window_r) - 2 == d) second = age_r[d];
      if (int'(window_r) - 3 == d) third = age_r[d];
    end
    o_block0_valid = second.valid;
    o_block0_slot = second.slot;
    o_block0_due = due_r[second.slot];
    o_block0_hdr_err = meta_r[second.slot].hdr_err;
    o_block0_stamp = stamp_r[second.slot];
    o_check_own_valid = pair_exists(second.valid, meta_r[second.slot].pair_exists,
                                    meta_r[second.slot].zero_column, first_valid);
    o_check_own_entry = meta_r[second.slot].entry;
    // A next block with the all-zero predecessor forms no pair with this one, so its column
    // components say nothing of this block.
    o_check_next_valid = pair_exists(third.valid, meta_r[third.slot].pair_exists,
                                     meta_r[third.slot].zero_column, second.valid)
        && !meta_r[third.slot].zero_column;
    o_check_next_entry = meta_r[third.slot].entry;
    // A next block with a header error may be the first of a new chain, so the decodes of its
    // pair may have left a wrong codeword in this block.
    o_block0_next_err = second.valid && third.valid && meta_r[third.slot].pair_exists
        && !meta_r[third.slot].zero_column && meta_r[third.slot].hdr_err;
  end

  // DISCARDS
  // Blocks of the old window that have not started their output by the time its last commit is
  // written leave without output.
  always_comb begin
    discard_pick = '0;
    for (int s = WIN_SLOTS - 1; s >= 0; s--) begin
      if (discard_r[s]) discard_pick = WIN_SLOTS'(1) << s;
    end
    o_discard = discard_r != '0;
    o_discard_slot = '0;
    for (int s = 0; s < WIN_SLOTS; s++) begin
      if (discard_pick[s]) o_discard_slot = win_slot_t'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      old_r <= '0;
      discard_r <= '0;
      discard_wait_r <= '0;
    end else begin
      if (switch) begin
        old_r <= live_r & ~(switch_slot_valid_r ? WIN_SLOTS'(1) << switch_slot_r : '0);
        discard_wait_r <= DISCARD_WAIT_W'(DISCARD_WAIT);
      end else if (discard_wait_r == DISCARD_WAIT_W'(1)) begin
        discard_r <= old_r & live_r;
        old_r <= '0;
        discard_wait_r <= '0;
      end else if (discard_wait_r != '0) begin
        discard_wait_r <= discard_wait_r - 1'b1;
      end
      if (o_discard) discard_r <= discard_r & ~discard_pick;
    end
  end

  assign o_switch = switch;
  assign o_switch_now = switch_now;
  assign o_epoch_start = new_window;
  assign o_complete = complete_r;
  assign o_ingest_busy = in_block_r;
  assign o_ingest_age = block_age_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   !empty |-> int'(window_r) >= WINDOW_MIN && int'(window_r) <= WINDOW_MAX)
  else $error("window of %0d blocks", window_r);

  a_whole_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_beat_valid && in_block_r |-> !i_beat.first)
  else $error("first beat inside a block");

  a_mode_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_ingest_valid && !first_beat |-> i_beat.mode == block_mode_r)
  else $error("beat of mode %0h in a block of mode %0h", i_beat.mode, block_mode_r);

  a_complete_before_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   !(i_tick && o_ingest_valid && i_beat.last))
  else $error("last beat of a block in the cycle of a tick");

  a_one_complete_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_ingest_valid && i_beat.last |-> !complete_r || i_tick)
  else $error("two complete blocks wait for one period");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   take_first |-> !live_r[alloc_slot_r])
  else $error("window slot %0d allocated while its block is in the window", alloc_slot_r);

  // The old window's next period opened at the tick of the new mode's frame. Its first output
  // cannot be taken back, so the new mode must reach the scheduler before that output starts.
  // The output waits for the header decision, so no output may have started since the frame.
  a_switch_before_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   switch_now |-> !i_out_start && (out_age_r > i_since_frame || out_age_r == '1))
  else
    $error(
        "mode switch %0d cycles after its frame start and %0d after an output start",
        i_since_frame,
        out_age_r
    );

  // The register block makes a new W active at once when the window is idle, so no block may
  // enter before the decoder has loaded it.
  a_cfg_idle_stays_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_idle |=> empty)
  else $error("block entered the window in the cycle after an idle one");

  // A block that pairs with its predecessor was taken right after it, so it sits in the next slot.
  win_slot_t out_next_slot;
  logic      out_next_err;

  always_comb begin
    out_next_slot = win_slot_next(i_out_slot);
    out_next_err = live_r[out_next_slot] && meta_r[out_next_slot].pair_exists
        && !meta_r[out_next_slot].zero_column && meta_r[out_next_slot].hdr_err;
  end

  a_mark_after_hdr_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_out_start && out_next_err |-> i_out_uncorrectable)
  else $error("block of slot %0d output unmarked before a block with a header error", i_out_slot);

  a_discard_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   mode_change |-> discard_r == '0 && discard_wait_r == '0 && !switch_pending_r)
  else $error("mode change while the last one is still in progress");
`endif

endmodule
