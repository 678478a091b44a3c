// HD decoder between the receive deframer and the egress.
module msn_hd_decoder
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

    // RECEIVED BLOCKS
    input logic i_beat_valid,
    input logic [BEAT_W-1:0] i_beat_data,
    input rx_beat_t i_beat,
    input logic i_beat_hdr_err,
    input logic [LATENCY_W-1:0] i_beat_stamp,  // line cycle of the first bit of the arriving block
    input logic i_mode_notice,  // a decoded header switched the receive mode
    input mode_t i_notice_mode,
    input logic i_hdr_decided,  // the header of the last frame start is decided

    // CONFIGURATION
    input  logic [WINDOW_W-1:0]               i_cfg_window,
    input  logic [   NUM_M-1:0][PASSES_W-1:0] i_cfg_passes,
    output logic                              o_cfg_wait,
    output logic                              o_cfg_take,
    output logic                              o_cfg_idle,

    // DECODED BLOCKS
    output logic                     o_beat_valid,
    output logic     [   BEAT_W-1:0] o_beat_data,
    output rx_beat_t                 o_beat,
    output logic                     o_beat_hdr_err,
    output logic     [LATENCY_W-1:0] o_beat_stamp,    // of the block whose first beat leaves

    // COUNTER EVENTS
    output logic [CNT_ADD_W-1:0] o_corr_ones,
    output logic [CNT_ADD_W-1:0] o_corr_zeros,
    output logic                 o_uncorrectable,
    output logic [CNT_ADD_W-1:0] o_decode_drop,
    output logic                 o_lof_frame
);

  localparam int POS_W = ROW_W + 1;
  localparam int M_SEL_W = $clog2(NUM_M);

  // RECEIVE RESET
  // The engine array, the syndrome store and the window take the receive reset from flops of
  // their own beside them, one cycle late, so the soft reset flop of the register block drives a
  // few flops instead of about 620,000. Their outputs are masked in that cycle, and nothing is sent
  // to them in the first cycle after a release (a_late_units_idle). The scheduler keeps the
  // immediate reset because its configuration and loss-of-frame outputs follow it in the same cycle.
  logic rx_reset;
  logic engine_flush_r;
  logic store_reset_r;
  logic window_reset_r;
  logic late_reset_r;  // masks the outputs of the three units
  logic store_rst_n;
  logic window_rst_n;

  assign rx_reset = !i_rst_n || i_srst;

  (* keep *)
  always_ff @(posedge i_clk) begin
    engine_flush_r <= rx_reset;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    store_reset_r <= rx_reset;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    window_reset_r <= rx_reset;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    late_reset_r <= rx_reset;
  end

  // The block reset also reaches the stores directly, as it reaches the engine array, because the
  // flops above hold no value in the first cycle of a power-on reset.
  assign store_rst_n  = i_rst_n && !store_reset_r;
  assign window_rst_n = i_rst_n && !window_reset_r;

  // SCHEDULER
  logic                  ingest_valid;
  win_slot_t             ingest_slot;
  pair_id_t              ingest_entry;
  pair_id_t              ingest_next_entry;
  logic                  ingest_first;
  logic                  ingest_clear;
  logic                  issue_valid;
  pair_id_t              issue_pair;
  pair_id_t              issue_prev;
  logic                  issue_prev_valid;
  pair_id_t              issue_next;
  logic                  issue_next_valid;
  win_slot_t             issue_slot;
  win_slot_t             issue_prev_slot;
  logic      [ROW_W-1:0] issue_first;
  m_sel_e                issue_m_sel;
  t_sel_e                issue_t_sel;
  logic                  issue_zero_column;
  logic                  issue_final_column;
  logic                  check_valid;
  pair_id_t              check_pair;
  logic      [T_MAX-1:0] check_synd_en;
  logic                  check_done;
  logic                  check_answer;
  logic                  check_nonzero;
  logic                  out_start;
  win_slot_t             out_slot;
  mode_t                 out_mode;
  logic                  out_uncorrectable;
  logic                  discard;
  win_slot_t             discard_slot;

  msn_hd_scheduler #(
      .E(E)
  ) u_scheduler (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_srst              (i_srst),
      .i_frame_start       (i_frame_start),
      .i_sync              (i_sync),
      .i_loss              (i_loss),
      .i_beat_valid        (i_beat_valid),
      .i_beat              (i_beat),
      .i_beat_hdr_err      (i_beat_hdr_err),
      .i_beat_stamp        (i_beat_stamp),
      .i_mode_notice       (i_mode_notice),
      .i_notice_mode       (i_notice_mode),
      .i_hdr_decided       (i_hdr_decided),
      .i_cfg_window        (i_cfg_window),
      .i_cfg_passes        (i_cfg_passes),
      .o_cfg_wait          (o_cfg_wait),
      .o_cfg_take          (o_cfg_take),
      .o_cfg_idle          (o_cfg_idle),
      .o_ingest_valid      (ingest_valid),
      .o_ingest_slot       (ingest_slot),
      .o_ingest_entry      (ingest_entry),
      .o_ingest_next_entry (ingest_next_entry),
      .o_ingest_first      (ingest_first),
      .o_ingest_clear      (ingest_clear),
      .o_issue_valid       (issue_valid),
      .o_issue_pair        (issue_pair),
      .o_issue_prev        (issue_prev),
      .o_issue_prev_valid  (issue_prev_valid),
      .o_issue_next        (issue_next),
      .o_issue_next_valid  (issue_next_valid),
      .o_issue_slot        (issue_slot),
      .o_issue_prev_slot   (issue_prev_slot),
      .o_issue_first       (issue_first),
      .o_issue_m_sel       (issue_m_sel),
      .o_issue_t_sel       (issue_t_sel),
      .o_issue_zero_column (issue_zero_column),
      .o_issue_final_column(issue_final_column),
      .o_check_valid       (check_valid),
      .o_check_pair        (check_pair),
      .o_check_synd_en     (check_synd_en),
      .i_check_valid       (check_answer),
      .i_check_nonzero     (check_nonzero),
      .o_out_start         (out_start),
      .o_out_slot          (out_slot),
      .o_out_mode          (out_mode),
      .o_out_uncorrectable (out_uncorrectable),
      .i_out_valid         (o_beat_valid),
      .i_out_beat          (o_beat),
      .o_out_hdr_err       (o_beat_hdr_err),
      .o_out_stamp         (o_beat_stamp),
      .o_discard           (discard),
      .o_discard_slot      (discard_slot),
      .o_lof_frame         (o_lof_frame)
  );

  // SYNDROME STORE
  logic                                         synd_valid;
  logic      [    E-1:0][SYND_W-1:0]            synd;
  logic                                         commit_valid;
  pair_id_t                                     commit_pair;
  pair_id_t                                     commit_prev;
  logic                                         commit_prev_valid;
  pair_id_t                                     commit_next;
  logic                                         commit_next_valid;
  logic                                         store_next_valid;
  win_slot_t                                    commit_slot;
  win_slot_t                                    commit_prev_slot;
  logic      [ROW_W-1:0]                        commit_first;
  m_sel_e                                       commit_m_sel;
  logic      [    E-1:0][ T_MAX-1:0]            commit_flip_valid;
  logic      [    E-1:0][ T_MAX-1:0][POS_W-1:0] commit_pos;
  logic      [    E-1:0][ T_MAX-1:0][ GF_M-1:0] commit_element;

  msn_hd_syndrome_store #(
      .E    (E),
      .SLOTS(PAIR_ENTRIES)
  ) u_store (
      .i_clk               (i_clk),
      .i_rst_n             (store_rst_n),
      .i_ingest_valid      (ingest_valid),
      .i_ingest_slot       (ingest_entry),
      .i_ingest_next_slot  (ingest_next_entry),
      .i_ingest_first      (ingest_first),
      .i_ingest_chain_start(ingest_clear),
      .i_ingest_m_sel      (M_SEL_W'(i_beat.mode.m_sel)),
      .i_ingest_row        (i_beat.row),
      .i_ingest_data       (i_beat_data),
      .i_read_valid        (issue_valid),
      .i_read_pair         (issue_pair),
      .i_read_first        (issue_first),
      .o_read_valid        (synd_valid),
      .o_read_synd         (synd),
      .i_commit_valid      (commit_valid),
      .i_commit_pair       (commit_pair),
      .i_commit_first      (commit_first),
      .i_commit_m_sel      (M_SEL_W'(commit_m_sel)),
      .i_commit_prev       (commit_prev),
      .i_commit_prev_valid (commit_prev_valid),
      .i_commit_next       (commit_next),
      .i_commit_next_valid (store_next_valid),
      .i_commit_flip_valid (commit_flip_valid),
      .i_commit_pos        (commit_pos),
      .i_commit_element    (commit_element),
      .i_check_valid       (check_valid),
      .i_check_pair        (check_pair),
      .i_check_synd_en     (check_synd_en),
      .o_check_valid       (check_done),
      .o_check_nonzero     (check_nonzero)
  );

  assign check_answer = check_done && !late_reset_r;

  // ENGINE ARRAY
  logic [CNT_ADD_W-1:0] decode_drop;

  msn_hd_engine_array #(
      .E    (E),
      .PAIRS(PAIR_ENTRIES),
      .SLOTS(WIN_SLOTS)
  ) u_engines (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (engine_flush_r),
      .i_issue_valid       (issue_valid),
      .i_issue_pair        (issue_pair),
      .i_issue_prev        (issue_prev),
      .i_issue_prev_valid  (issue_prev_valid),
      .i_issue_next        (issue_next),
      .i_issue_next_valid  (issue_next_valid),
      .i_issue_slot        (issue_slot),
      .i_issue_prev_slot   (issue_prev_slot),
      .i_issue_first       (issue_first),
      .i_issue_m_sel       (issue_m_sel),
      .i_issue_t_sel       (issue_t_sel),
      .i_issue_zero_column (issue_zero_column),
      .i_issue_final_column(issue_final_column),
      .i_synd_valid        (synd_valid),
      .i_synd              (synd),
      .o_commit_valid      (commit_valid),
      .o_commit_pair       (commit_pair),
      .o_commit_prev       (commit_prev),
      .o_commit_prev_valid (commit_prev_valid),
      .o_commit_next       (commit_next),
      .o_commit_next_valid (commit_next_valid),
      .o_commit_slot       (commit_slot),
      .o_commit_prev_slot  (commit_prev_slot),
      .o_commit_first      (commit_first),
      .o_commit_m_sel      (commit_m_sel),
      .o_commit_flip_valid (commit_flip_valid),
      .o_commit_pos        (commit_pos),
      .o_commit_element    (commit_element),
      .o_drop_count        (decode_drop)
  );

  assign o_decode_drop = late_reset_r ? '0 : decode_drop;

  // CHAIN RESTART
  // A block that does not link clears the entry in which its predecessor's columns were being
  // collected. Row-half crossings of decodes issued before the pair table saw the clear would land
  // in the new block's rows, so they are dropped at the store for L_D + 2 cycles after it.
  localparam int RESTART_SPAN = DECODE_LATENCY + 2;
  localparam int RESTART_W = $clog2(RESTART_SPAN + 1);

  logic                     restart;
  logic                     restart_hit;
  logic     [RESTART_W-1:0] restart_wait_r;
  pair_id_t                 restart_entry_r;

  assign restart = ingest_valid && ingest_first && ingest_clear;

  always_ff @(posedge i_clk) begin
    if (rx_reset) begin
      restart_wait_r <= '0;
    end else if (restart) begin
      restart_wait_r <= RESTART_W'(RESTART_SPAN);
    end else if (restart_wait_r != '0) begin
      restart_wait_r <= restart_wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (restart) restart_entry_r <= ingest_entry;
  end

  always_comb begin
    restart_hit = (restart && commit_next == ingest_entry)
        || (restart_wait_r != '0 && commit_next == restart_entry_r);
    store_next_valid = commit_next_valid && !restart_hit;
  end

  // WINDOW STORE
  // A block carries the scheduler's pairing to the egress instead of the deframer's chain flag.
  // The egress compares BIP-8 only with a paired predecessor, and a block that opens a window
  // after a loss still continues the deframer's chain.
  rx_beat_t                 ingest_beat;
  logic                     out_busy;
  logic                     out_valid;
  logic                     corr_valid;
  // Counts are added per beat, so the block boundary of the counts is not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic                     corr_last;
  // verilator lint_on UNUSEDSIGNAL
  logic     [CNT_ADD_W-1:0] corr_ones;
  logic     [CNT_ADD_W-1:0] corr_zeros;

  always_comb begin
    ingest_beat = i_beat;
    ingest_beat.linked = !ingest_clear;
  end

  msn_hd_window #(
      .M_MAX(M_MAX),
      .E    (E),
      .SLOTS(WIN_SLOTS)
  ) u_window (
      .i_clk              (i_clk),
      .i_rst_n            (window_rst_n),
      .i_ingest_valid     (ingest_valid),
      .i_ingest_beat      (ingest_beat),
      .i_ingest_data      (i_beat_data),
      .i_ingest_slot      (ingest_slot),
      .i_commit_valid     (commit_valid),
      .i_commit_pair      (commit_slot),
      .i_commit_prev      (commit_prev_slot),
      .i_commit_first     (commit_first),
      .i_commit_flip_valid(commit_flip_valid),
      .i_commit_pos       (commit_pos),
      .i_out_start        (out_start),
      .i_out_slot         (out_slot),
      .i_out_mode         (out_mode),
      .i_out_uncorrectable(out_uncorrectable),
      .i_discard          (discard),
      .i_discard_slot     (discard_slot),
      .o_out_busy         (out_busy),
      .o_out_valid        (out_valid),
      .o_out_beat         (o_beat),
      .o_out_data         (o_beat_data),
      .o_corr_valid       (corr_valid),
      .o_corr_last        (corr_last),
      .o_corr_ones        (corr_ones),
      .o_corr_zeros       (corr_zeros)
  );

  assign o_beat_valid = out_valid && !late_reset_r;

  // COUNTER EVENTS
  assign o_corr_ones = corr_valid && !late_reset_r ? corr_ones : '0;
  assign o_corr_zeros = corr_valid && !late_reset_r ? corr_zeros : '0;
  assign o_uncorrectable = o_beat_valid && o_beat.last && o_beat.uncorrectable;

  // ASSERTIONS
`ifndef SYNTHESIS
  win_slot_t out_active_slot_r;
  logic      late_reset_past_r;

  always_ff @(posedge i_clk) begin
    if (out_start) out_active_slot_r <= out_slot;
    late_reset_past_r <= late_reset_r;
  end

  // The store loses the reads of the two cycles before its own reset, a cycle after the receive
  // reset.
  a_read_with_issue :
  assert property (@(posedge i_clk) disable iff (rx_reset || late_reset_r || late_reset_past_r)
                   synd_valid == $past(
      issue_valid, 2
  ))
  else $error("store read out of step with the issue");

  a_commit_slots_differ :
  assert property (@(posedge i_clk) disable iff (rx_reset)
                   commit_valid |-> commit_slot != commit_prev_slot)
  else $error("commit with the same slot for the pair and its predecessor");

  a_discard_idle_slot :
  assert property (@(posedge i_clk) disable iff (rx_reset || late_reset_r)
                   discard |-> !commit_valid && !(out_busy && discard_slot == out_active_slot_r))
  else $error("discard of slot %0d while it is in use", discard_slot);

  a_late_units_idle :
  assert property (@(posedge i_clk) disable iff (rx_reset)
                   late_reset_r |-> !ingest_valid && !issue_valid && !check_valid && !out_start
                                    && !discard)
  else $error("request to a unit that is still in reset");
`endif

endmodule
