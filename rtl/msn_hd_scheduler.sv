// HD decoder scheduler.
module msn_hd_scheduler
  import msn_pkg::*;
  import msn_hd_sched_pkg::*;
#(
    parameter int E = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // ALIGNER
    input logic i_frame_start,
    input logic i_sync,
    input logic i_loss,

    // DEFRAMER BEATS
    input logic                     i_beat_valid,
    input rx_beat_t                 i_beat,
    input logic                     i_beat_hdr_err,
    input logic     [LATENCY_W-1:0] i_beat_stamp,
    input logic                     i_mode_notice,
    input mode_t                    i_notice_mode,
    input logic                     i_hdr_decided,

    // CONFIGURATION
    input  logic [WINDOW_W-1:0]               i_cfg_window,
    input  logic [   NUM_M-1:0][PASSES_W-1:0] i_cfg_passes,
    output logic                              o_cfg_wait,
    output logic                              o_cfg_take,
    output logic                              o_cfg_idle,

    // INGEST
    output logic      o_ingest_valid,
    output win_slot_t o_ingest_slot,
    output pair_id_t  o_ingest_entry,
    output pair_id_t  o_ingest_next_entry,
    output logic      o_ingest_first,
    output logic      o_ingest_clear,

    // ISSUE
    output logic                  o_issue_valid,
    output pair_id_t              o_issue_pair,
    output pair_id_t              o_issue_prev,
    output logic                  o_issue_prev_valid,
    output pair_id_t              o_issue_next,
    output logic                  o_issue_next_valid,
    output win_slot_t             o_issue_slot,
    output win_slot_t             o_issue_prev_slot,
    output logic      [ROW_W-1:0] o_issue_first,
    output m_sel_e                o_issue_m_sel,
    output t_sel_e                o_issue_t_sel,
    output logic                  o_issue_zero_column,
    output logic                  o_issue_final_column,

    // UNCORRECTABLE CHECK
    output logic                 o_check_valid,
    output pair_id_t             o_check_pair,
    output logic     [T_MAX-1:0] o_check_synd_en,
    input  logic                 i_check_valid,
    input  logic                 i_check_nonzero,

    // OUTPUT
    output logic                      o_out_start,
    output win_slot_t                 o_out_slot,
    output mode_t                     o_out_mode,
    output logic                      o_out_uncorrectable,
    input  logic                      i_out_valid,
    input  rx_beat_t                  i_out_beat,
    output logic                      o_out_hdr_err,
    output logic      [LATENCY_W-1:0] o_out_stamp,

    // MODE CHANGE
    output logic      o_discard,
    output win_slot_t o_discard_slot,

    // COUNTER EVENTS
    output logic o_lof_frame
);

  // TIMER
  logic   epoch_start;
  logic   complete;
  logic   tick;
  logic   tick_real;
  logic   lost;
  timer_t phase;
  timer_t since_frame;

  msn_hd_sched_timer u_timer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst       (i_srst),
      .i_frame_start(i_frame_start),
      .i_sync       (i_sync),
      .i_loss       (i_loss),
      .i_epoch_start(epoch_start),
      .i_complete   (complete),
      .o_tick       (tick),
      .o_tick_real  (tick_real),
      .o_lost       (lost),
      .o_phase      (phase),
      .o_since_frame(since_frame),
      .o_lof_frame  (o_lof_frame)
  );

  // BLOCKS
  logic                        out_start;
  win_slot_t                   out_slot;
  logic                        ingest_busy;
  timer_t                      ingest_age;
  logic                        switch;
  logic                        switch_now;
  logic                        period_tick;
  logic                        period_tick_real;
  logic       [  WINDOW_W-1:0] window;
  logic       [  PASSES_W-1:0] passes;
  mode_t                       mode;
  pair_info_t [WINDOW_MAX-1:0] pair_info;
  logic                        block0_valid;
  win_slot_t                   block0_slot;
  timer_t                      block0_due;
  logic                        block0_hdr_err;
  logic                        block0_next_err;
  logic       [ LATENCY_W-1:0] block0_stamp;
  logic                        check_own_valid;
  pair_id_t                    check_own_entry;
  logic                        check_next_valid;
  pair_id_t                    check_next_entry;

  msn_hd_sched_blocks u_blocks (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_srst             (i_srst),
      .i_beat_valid       (i_beat_valid),
      .i_beat             (i_beat),
      .i_beat_hdr_err     (i_beat_hdr_err),
      .i_beat_stamp       (i_beat_stamp),
      .i_mode_notice      (i_mode_notice),
      .i_notice_mode      (i_notice_mode),
      .i_cfg_window       (i_cfg_window),
      .i_cfg_passes       (i_cfg_passes),
      .i_tick             (tick),
      .i_lost             (lost),
      .i_since_frame      (since_frame),
      .o_epoch_start      (epoch_start),
      .o_complete         (complete),
      .i_out_start        (out_start),
      .i_out_slot         (out_slot),
      .i_out_uncorrectable(o_out_uncorrectable),
      .o_ingest_valid     (o_ingest_valid),
      .o_ingest_slot      (o_ingest_slot),
      .o_ingest_entry     (o_ingest_entry),
      .o_ingest_next_entry(o_ingest_next_entry),
      .o_ingest_first     (o_ingest_first),
      .o_ingest_clear     (o_ingest_clear),
      .o_ingest_busy      (ingest_busy),
      .o_ingest_age       (ingest_age),
      .o_switch           (switch),
      .o_switch_now       (switch_now),
      .o_discard          (o_discard),
      .o_discard_slot     (o_discard_slot),
      .o_window           (window),
      .o_passes           (passes),
      .o_mode             (mode),
      .o_cfg_wait         (o_cfg_wait),
      .o_cfg_take         (o_cfg_take),
      .o_cfg_idle         (o_cfg_idle),
      .o_pair_info        (pair_info),
      .o_block0_valid     (block0_valid),
      .o_block0_slot      (block0_slot),
      .o_block0_due       (block0_due),
      .o_block0_hdr_err   (block0_hdr_err),
      .o_block0_next_err  (block0_next_err),
      .o_block0_stamp     (block0_stamp),
      .o_check_own_valid  (check_own_valid),
      .o_check_own_entry  (check_own_entry),
      .o_check_next_valid (check_next_valid),
      .o_check_next_entry (check_next_entry)
  );

  // SLOTS
  logic                  slot_cycle;
  logic [PAIR_IDX_W-1:0] slot_pair;

  msn_hd_sched_slots #(
      .E(E)
  ) u_slots (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_srst              (i_srst),
      .i_tick              (tick),
      .i_halt              (switch),
      .i_stop              (switch_now),
      .i_window            (window),
      .i_passes            (passes),
      .i_m_sel             (mode.m_sel),
      .i_t_sel             (mode.t_sel),
      .i_pair_info         (pair_info),
      .o_issue_valid       (o_issue_valid),
      .o_issue_pair        (o_issue_pair),
      .o_issue_prev        (o_issue_prev),
      .o_issue_prev_valid  (o_issue_prev_valid),
      .o_issue_next        (o_issue_next),
      .o_issue_next_valid  (o_issue_next_valid),
      .o_issue_slot        (o_issue_slot),
      .o_issue_prev_slot   (o_issue_prev_slot),
      .o_issue_first       (o_issue_first),
      .o_issue_m_sel       (o_issue_m_sel),
      .o_issue_t_sel       (o_issue_t_sel),
      .o_issue_zero_column (o_issue_zero_column),
      .o_issue_final_column(o_issue_final_column),
      .o_slot              (slot_cycle),
      .o_slot_pair         (slot_pair)
  );

  // OUTPUT
  // The tick that ends a window opens no period.
  assign period_tick = tick && !switch;
  assign period_tick_real = tick_real && !switch;

  msn_hd_sched_output u_output (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_srst             (i_srst),
      .i_tick             (period_tick),
      .i_tick_real        (period_tick_real),
      .i_phase            (phase),
      .i_switch           (switch),
      .i_switch_now       (switch_now),
      .i_mode             (mode),
      .i_frame_start      (i_frame_start),
      .i_hdr_decided      (i_hdr_decided),
      .i_block0_valid     (block0_valid),
      .i_block0_slot      (block0_slot),
      .i_block0_due       (block0_due),
      .i_block0_hdr_err   (block0_hdr_err),
      .i_block0_next_err  (block0_next_err),
      .i_block0_stamp     (block0_stamp),
      .i_check_own_valid  (check_own_valid),
      .i_check_own_entry  (check_own_entry),
      .i_check_next_valid (check_next_valid),
      .i_check_next_entry (check_next_entry),
      .o_check_valid      (o_check_valid),
      .o_check_pair       (o_check_pair),
      .o_check_synd_en    (o_check_synd_en),
      .i_check_valid      (i_check_valid),
      .i_check_nonzero    (i_check_nonzero),
      .o_out_start        (out_start),
      .o_out_slot         (out_slot),
      .o_out_mode         (o_out_mode),
      .o_out_uncorrectable(o_out_uncorrectable),
      .i_out_valid        (i_out_valid),
      .i_out_beat         (i_out_beat),
      .o_out_hdr_err      (o_out_hdr_err),
      .o_out_stamp        (o_out_stamp),
      .i_ingest_valid     (o_ingest_valid),
      .i_ingest_slot      (o_ingest_slot),
      .i_ingest_row       (i_beat.row),
      .i_ingest_m_sel     (i_beat.mode.m_sel)
  );

  assign o_out_start = out_start;
  assign o_out_slot  = out_slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  longint                 cycle;
  longint                 last_commit       [WIN_SLOTS];
  logic   [TICK_LEAD-1:0] tick_d;
  int                     period_slots;
  int                     period_limit;
  int                     period_limit_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      cycle <= 0;
      tick_d <= '0;
      period_slots <= 0;
      period_limit <= 0;
      for (int s = 0; s < WIN_SLOTS; s++) last_commit[s] <= -1;
    end else begin
      cycle <= cycle + 1;
      tick_d <= {
        tick_d[TICK_LEAD-2:0] & {(TICK_LEAD - 1) {!switch_now}}, period_tick && !switch_now
      };
      if (tick_d[0]) begin
        period_limit_next <= (int'(passes) * (int'(window) - 1) * int'(mode_m(mode.m_sel))) >>
            $clog2(E);
      end
      if (tick_d[TICK_LEAD-1]) begin
        period_slots <= int'(slot_cycle);
        period_limit <= period_limit_next;
      end else begin
        period_slots <= period_slots + int'(slot_cycle);
      end
      if (o_issue_valid) begin
        last_commit[o_issue_slot] <= cycle + longint'(DECODE_LATENCY);
        if (!o_issue_final_column)
          last_commit[o_issue_prev_slot] <= cycle + longint'(DECODE_LATENCY);
      end
    end
  end

  // The slot of a period that would issue in or after the next period start is never issued.
  a_first_slot_at_period_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   tick_d[TICK_LEAD-1] |-> slot_cycle && slot_pair == PAIR_IDX_W'(1)
                                           && o_issue_first == '0)
  else $error("period starts without its first slot");

  a_slots_per_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   !tick_d[TICK_LEAD-1] && slot_cycle |-> period_slots < period_limit)
  else $error("slot %0d of a period of %0d slots", period_slots, period_limit);

  a_one_slot_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_issue_valid |-> slot_cycle && o_issue_slot != o_issue_prev_slot)
  else $error("issue outside a slot cycle");

  a_output_after_last_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   out_start |-> cycle > last_commit[out_slot])
  else $error("output of slot %0d before its commit in cycle %0d", out_slot, last_commit[out_slot]);

  a_block_complete_before_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   tick_real |-> !ingest_busy || ingest_age < timer_t'(FRAME_TO_TICK))
  else $error("block still arriving at the start of its period");
`endif

endmodule
