// Block output timing and uncorrectable check of the HD decoder.
module msn_hd_sched_output
  import msn_pkg::*;
  import msn_hd_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // PERIOD
    input logic   i_tick,
    input logic   i_tick_real,   // the tick follows a frame start
    input timer_t i_phase,
    input logic   i_switch,      // the window ends TICK_LEAD cycles from now
    input logic   i_switch_now,  // the window ends in this cycle
    input mode_t  i_mode,

    // HEADER DECISION
    input logic i_frame_start,  // aligner frame start
    input logic i_hdr_decided,  // the deframer decided the header of that frame

    // BLOCK 0 OF THE PERIOD A TICK OPENS
    input logic                      i_block0_valid,
    input win_slot_t                 i_block0_slot,
    input timer_t                    i_block0_due,
    input logic                      i_block0_hdr_err,
    input logic                      i_block0_next_err,
    input logic      [LATENCY_W-1:0] i_block0_stamp,
    input logic                      i_check_own_valid,
    input pair_id_t                  i_check_own_entry,
    input logic                      i_check_next_valid,
    input pair_id_t                  i_check_next_entry,

    // SYNDROME STORE CHECK
    output logic                 o_check_valid,
    output pair_id_t             o_check_pair,
    output logic     [T_MAX-1:0] o_check_synd_en,
    input  logic                 i_check_valid,
    input  logic                 i_check_nonzero,

    // WINDOW OUTPUT
    output logic o_out_start,
    output win_slot_t o_out_slot,
    output mode_t o_out_mode,
    output logic o_out_uncorrectable,
    input logic i_out_valid,
    // verilator lint_off UNUSEDSIGNAL
    input rx_beat_t i_out_beat,  // first beat, and rows for the shared slot check
    // verilator lint_on UNUSEDSIGNAL
    output logic o_out_hdr_err,
    output logic [LATENCY_W-1:0] o_out_stamp,

    // INGEST, FOR THE SHARED SLOT CHECK
    input logic                  i_ingest_valid,
    input win_slot_t             i_ingest_slot,
    input logic      [ROW_W-1:0] i_ingest_row,
    input m_sel_e                i_ingest_m_sel
);

  // BLOCK 0
  logic                      pending_r;
  timer_t                    wait_r;
  win_slot_t                 slot_r;
  logic                      hdr_err_r;
  logic      [LATENCY_W-1:0] stamp_r;
  logic                      uncorrectable_r;
  logic                      own_valid_r;
  pair_id_t                  own_entry_r;
  logic                      next_valid_r;
  pair_id_t                  next_entry_r;
  logic                      decision_wait_r;  // the last frame's header is still undecided
  logic                      hold_r;  // block 0 waits for the header of the frame of its tick
  logic                      start;
  logic                      cancel;

  // A header split by a line gap is decided late. The output of the period that frame opened
  // waits for the decision, so a mode change can still discard the block.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) decision_wait_r <= 1'b0;
    else if (i_frame_start) decision_wait_r <= 1'b1;
    else if (i_hdr_decided) decision_wait_r <= 1'b0;
  end

  // At the end of a window only an output that starts before that end goes ahead.
  assign start  = pending_r && wait_r == '0 && !(hold_r && decision_wait_r);
  assign cancel = i_switch && (i_switch_now ? !start : wait_r >= timer_t'(TICK_LEAD));

  // Output starts at max(c(b) + ceil(W * T), c(b + W)) + OFFSET. The due count holds the first
  // term and the tick phase gives the second.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      pending_r <= 1'b0;
      hold_r <= 1'b0;
      wait_r <= '0;
      slot_r <= '0;
      hdr_err_r <= 1'b0;
      uncorrectable_r <= 1'b0;
      own_valid_r <= 1'b0;
      own_entry_r <= '0;
      next_valid_r <= 1'b0;
      next_entry_r <= '0;
    end else begin
      if (i_tick && i_block0_valid) begin
        pending_r <= 1'b1;
        hold_r <= i_tick_real;
        wait_r <= ((i_block0_due > timer_t'(OUT_PHASE_MIN)) ? i_block0_due :
            timer_t'(OUT_PHASE_MIN)) - 1'b1;
        slot_r <= i_block0_slot;
        hdr_err_r <= i_block0_hdr_err;
        // A header error leaves the mode of the block unconfirmed, and one in the next block
        // leaves their pair unconfirmed.
        uncorrectable_r <= i_block0_hdr_err || i_block0_next_err;
        own_valid_r <= i_check_own_valid;
        own_entry_r <= i_check_own_entry;
        next_valid_r <= i_check_next_valid;
        next_entry_r <= i_check_next_entry;
      end else begin
        if (start || cancel) pending_r <= 1'b0;
        if (wait_r != '0) wait_r <= wait_r - 1'b1;
        if (i_check_valid && i_check_nonzero) uncorrectable_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tick && i_block0_valid) stamp_r <= i_block0_stamp;
  end

  // CHECK
  // Pair (b, b + 1) keeps changing in this period, so it is checked first, in P + L_D. Pair
  // (b - 1, b) saw its last commit before that and is checked one cycle later.
  always_comb begin
    o_check_valid = 1'b0;
    o_check_pair  = next_entry_r;
    if (pending_r && i_phase == timer_t'(CHECK_PHASE)) begin
      o_check_valid = next_valid_r;
    end
    if (pending_r && i_phase == timer_t'(CHECK_PHASE + 1)) begin
      o_check_valid = own_valid_r;
      o_check_pair  = own_entry_r;
    end
    for (int s = 0; s < T_MAX; s++) begin
      o_check_synd_en[s] = s < int'(mode_t_value(i_mode.t_sel));
    end
  end

  // START
  assign o_out_start = start;
  assign o_out_slot = slot_r;
  assign o_out_mode = i_mode;
  assign o_out_uncorrectable = uncorrectable_r;

  // HEADER ERROR AND STAMP OF THE OUTPUT BEATS
  // Taken at the start and moved to the beats at the first beat, so a start while the previous
  // block's last beats are still in the window pipeline does not relabel them.
  logic [LATENCY_W-1:0] stamp_next_r;

  always_ff @(posedge i_clk) begin
    if (start) stamp_next_r <= stamp_r;
  end

  assign o_out_stamp = stamp_next_r;

  logic hdr_err_next_r;
  logic hdr_err_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      hdr_err_next_r <= 1'b0;
      hdr_err_beat_r <= 1'b0;
    end else begin
      if (start) hdr_err_next_r <= hdr_err_r;
      if (i_out_valid && i_out_beat.first) hdr_err_beat_r <= hdr_err_next_r;
    end
  end

  assign o_out_hdr_err = (i_out_valid && i_out_beat.first) ? hdr_err_next_r : hdr_err_beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Output rows of the shared slot. Ingest writes a row one cycle after its beat, and the
  // output reads a row three cycles before its beat leaves, so ingest is compared three cycles
  // late against the rows already out.
  localparam int INGEST_LAG = 3;
  logic                       out_active_r;
  win_slot_t                  out_slot_r;
  int                         out_rows_r;
  int                         out_rows_now;
  logic      [INGEST_LAG-1:0] ingest_valid_d;
  win_slot_t [INGEST_LAG-1:0] ingest_slot_d;
  int                         ingest_row_end_d[INGEST_LAG];

  assign out_rows_now = i_out_valid ? int'(i_out_beat.row) + int'(mode_rows_per_beat(
      i_out_beat.mode.m_sel
  )) : out_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      out_active_r   <= 1'b0;
      out_rows_r     <= 0;
      ingest_valid_d <= '0;
    end else begin
      if (start) begin
        out_active_r <= 1'b1;
        out_slot_r   <= slot_r;
        out_rows_r   <= 0;
      end else if (i_out_valid) begin
        out_rows_r <= out_rows_now;
        if (i_out_beat.last) out_active_r <= 1'b0;
      end
      ingest_valid_d <= {ingest_valid_d[INGEST_LAG-2:0], i_ingest_valid};
    end
    ingest_slot_d[0] <= i_ingest_slot;
    ingest_row_end_d[0] <= int'(i_ingest_row) + int'(mode_rows_per_beat(i_ingest_m_sel));
    for (int d = 1; d < INGEST_LAG; d++) begin
      ingest_slot_d[d] <= ingest_slot_d[d-1];
      ingest_row_end_d[d] <= ingest_row_end_d[d-1];
    end
  end

  a_output_ahead_of_ingest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   ingest_valid_d[INGEST_LAG-1] && out_active_r
                   && ingest_slot_d[INGEST_LAG-1] == out_slot_r
                   |-> out_rows_now >= ingest_row_end_d[INGEST_LAG-1])
  else
    $error(
        "ingest of rows up to %0d into slot %0d with %0d rows out",
        ingest_row_end_d[INGEST_LAG-1],
        out_slot_r,
        out_rows_now
    );

  a_start_without_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) start |-> !out_active_r)
  else $error("output start of slot %0d while slot %0d is still output", slot_r, out_slot_r);

  a_one_block0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_tick && i_block0_valid |-> !pending_r)
  else $error("block 0 of a new period while the last one waits for output");

  // Every frame start gets its header decision before the next one, and a held output has
  // started by then.
  a_decision_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_frame_start |-> !decision_wait_r && !(pending_r && hold_r))
  else $error("frame start with the last decision missing or a held block 0 still waiting");

  a_decision_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_hdr_decided |-> decision_wait_r && !i_frame_start)
  else $error("header decision without a frame start");
`endif

endmodule
