// Messina-FEC top level, HD build with the staircase code.
module msn_fec_hd
  import msn_pkg::*;
#(
    parameter int ENGINES = 64
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // CLIENT TRANSMIT
    input  logic [ CLIENT_W-1:0] i_tx_tdata,
    input  logic                 i_tx_tvalid,
    output logic                 o_tx_tready,
    // CLIENT RECEIVE
    output logic [ CLIENT_W-1:0] o_rx_tdata,
    output logic                 o_rx_tvalid,
    output logic                 o_rx_tuser,
    // LINE TRANSMIT
    output logic [HD_LINE_W-1:0] o_tx_line_data,
    output logic                 o_tx_line_valid,
    input  logic                 i_tx_line_ready,
    // LINE RECEIVE
    input  logic [HD_LINE_W-1:0] i_rx_line_data,
    input  logic                 i_rx_line_valid,
    // APB
    input  logic                 i_psel,
    input  logic                 i_penable,
    input  logic                 i_pwrite,
    input  logic [         11:0] i_paddr,
    input  logic [         31:0] i_pwdata,
    input  logic [          3:0] i_pstrb,
    output logic [         31:0] o_prdata,
    output logic                 o_pready,
    output logic                 o_pslverr,
    output logic                 o_irq
);

  // REGISTER BLOCK SIGNALS
  logic                                           tx_srst;
  logic                                           rx_srst;
  tx_cfg_t                                        tx_active;
  logic                                           tx_pending;
  logic                                           tx_apply;
  // Shadow sets are for software only, and some active fields have no user in the HD build.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_cfg_t                                        tx_shadow;
  rx_cfg_t                                        rx_active;
  rx_cfg_t                                        rx_shadow;
  rx_cfg_t                                        rx_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           rx_pending;
  logic                                           rx_apply;
  logic                                           rx_cfg_take;
  logic                                           rx_cfg_idle;
  logic                                           snapshot;
  logic         [     CNT_NUM-1:0][    CNT_W-1:0] snapshot_values;
  logic         [     CNT_NUM-1:0][CNT_ADD_W-1:0] cnt_add;
  logic         [     IRQ_NUM-1:0]                irq_set;

  // TRANSMIT SIGNALS
  logic         [FIFO_LEVEL_W-1:0]                ingress_level;
  logic         [             1:0]                ingress_head_valid;
  logic         [             1:0][ CLIENT_W-1:0] ingress_head_data;
  logic         [             1:0]                ingress_pop;
  logic                                           tx_word_taken;
  logic                                           build_valid;
  logic                                           build_ready;
  logic         [      BEAT_W-1:0]                build_data;
  tx_beat_t                                       build_beat;
  logic                                           coded_valid;
  logic                                           coded_ready;
  logic         [      BEAT_W-1:0]                coded_data;
  tx_beat_t                                       coded_beat;
  logic                                           tx_frame_start;
  logic                                           tx_drain;
  mode_t                                          tx_line_mode;
  logic                                           tx_underrun;
  logic                                           remote_uncorrectable_r;

  // RECEIVE SIGNALS
  logic         [   HD_LINE_W-1:0]                align_data;
  logic                                           align_valid;
  logic                                           align_frame_start;
  logic         [  LINE_POS_W-1:0]                align_frame_pos;
  logic                                           align_sync;
  m_sel_e                                         align_m_sel;
  align_state_e                                   align_state;
  logic         [             1:0]                align_rotation;
  logic                                           align_loss;
  logic                                           align_sync_gained;
  logic                                           len_update;
  m_sel_e                                         len_m_sel;
  logic                                           block_valid;
  logic         [      BEAT_W-1:0]                block_data;
  rx_beat_t                                       block_beat;
  logic                                           block_hdr_err;
  logic                                           decoded_valid;
  logic         [      BEAT_W-1:0]                decoded_data;
  rx_beat_t                                       decoded_beat;
  logic                                           decoded_hdr_err;
  logic         [   LATENCY_W-1:0]                block_stamp;
  logic         [   LATENCY_W-1:0]                decoded_stamp;
  logic         [   LATENCY_W-1:0]                latency;
  logic                                           rx_cfg_wait;
  logic         [   CNT_ADD_W-1:0]                corr_ones_add;
  logic         [   CNT_ADD_W-1:0]                corr_zeros_add;
  logic         [   CNT_ADD_W-1:0]                decode_drop_add;
  logic                                           uncorrectable_block;
  logic                                           lof_frame;
  logic                                           hdr_err;
  logic                                           hdr_decided;
  logic                                           lom;
  logic                                           rx_mode_change;
  mode_t                                          rx_mode;
  logic                                           rx_mode_valid;
  logic                                           rx_word_out;
  logic                                           rx_block_out;
  logic                                           rx_block_uncorrectable;
  logic         [             3:0]                bip_err_add;
  logic         [    CLIENT_W-1:0]                payload_word;
  logic                                           payload_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [             8:0]                egress_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   CNT_ADD_W-1:0]                prbs_err_add;
  logic                                           prbs_error;
  logic                                           prbs_lock;
  logic                                           prbs_lock_loss;
  logic         [            31:0]                rx_oh_user;
  logic         [            15:0]                rx_oh_status;

  // BLOCK RESET
  logic                                           regs_rst_n_r;
  logic                                           perf_mon_rst_n_r;
  logic                                           tx_ingress_rst_n_r;
  logic                                           frame_builder_rst_n_r;
  logic                                           encoder_rst_n_r;
  logic                                           tx_gearbox_rst_n_r;
  logic                                           rx_aligner_rst_n_r;
  logic                                           rx_deframer_rst_n_r;
  logic                                           decoder_rst_n_r;
  logic                                           rx_egress_rst_n_r;
  logic                                           rx_latency_rst_n_r;
  logic                                           prbs_checker_rst_n_r;
  logic                                           glue_rst_n_r;
  logic                                           port_enable;
  logic                                           ingress_tready;
  logic                                           gearbox_line_valid;
  logic                                           egress_tvalid;
  logic                                           apb_ready;
  logic                                           apb_error;
  logic                                           irq_level;

  // i_rst_n is registered once in front of every unit, so the port drives a few flops instead of
  // the reset of every register. A copy is itself the reset and has none of its own. Each copy is
  // kept, because synthesis merges identical flops.
  (* keep *)
  always_ff @(posedge i_clk) begin
    regs_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    perf_mon_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    tx_ingress_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    frame_builder_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    encoder_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    tx_gearbox_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    rx_aligner_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    rx_deframer_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    decoder_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    rx_egress_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    rx_latency_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    prbs_checker_rst_n_r <= i_rst_n;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    glue_rst_n_r <= i_rst_n;
  end

  // PORT GATES
  // The units still run in the first cycle of a reset, and after a one-cycle reset their registers
  // are cleared only at the end of the first cycle after the release. The transfer ports and the
  // interrupt are therefore held low from i_rst_n itself and from the glue copy.
  assign port_enable     = i_rst_n && glue_rst_n_r;
  assign o_tx_tready     = ingress_tready && port_enable;
  assign o_tx_line_valid = gearbox_line_valid && port_enable;
  assign o_rx_tvalid     = egress_tvalid && port_enable;
  assign o_pready        = apb_ready && port_enable;
  assign o_pslverr       = apb_error && port_enable;
  assign o_irq           = irq_level && port_enable;

  // REGISTERS AND COUNTERS
  msn_regs #(
      .BUILD_SD(0),
      .ENGINES (ENGINES)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (regs_rst_n_r),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_prdata       (o_prdata),
      .o_pready       (apb_ready),
      .o_pslverr      (apb_error),
      .o_tx_srst      (tx_srst),
      .o_rx_srst      (rx_srst),
      .o_tx_active    (tx_active),
      .o_tx_shadow    (tx_shadow),
      .o_tx_pending   (tx_pending),
      .i_tx_apply     (tx_apply),
      .o_rx_active    (rx_active),
      .o_rx_shadow    (rx_shadow),
      .o_rx_pending   (rx_pending),
      .i_rx_apply     (rx_apply),
      .o_rx_request   (rx_request),
      .i_rx_cfg_take  (rx_cfg_take),
      .i_rx_cfg_idle  (rx_cfg_idle),
      .i_rx_state     (align_state),
      .i_rx_rotation  (align_rotation),
      .i_tx_drain     (tx_drain),
      .i_tx_line_mode (tx_line_mode),
      .i_rx_mode      (rx_mode),
      .i_rx_mode_valid(rx_mode_valid),
      .i_prbs_lock    (prbs_lock),
      .i_rx_oh_user   (rx_oh_user),
      .i_rx_oh_status (rx_oh_status),
      .i_latency      (latency),
      .i_irq_set      (irq_set),
      .o_irq          (irq_level),
      .o_snapshot     (snapshot),
      .i_snapshot     (snapshot_values)
  );

  msn_perf_mon u_perf_mon (
      .i_clk     (i_clk),
      .i_rst_n   (perf_mon_rst_n_r),
      .i_cnt_add (cnt_add),
      .i_snapshot(snapshot),
      .o_snapshot(snapshot_values)
  );

  // COUNTER EVENTS
  always_comb begin
    cnt_add                  = '0;
    cnt_add[CNT_CORR_ONES]   = corr_ones_add;
    cnt_add[CNT_CORR_ZEROS]  = corr_zeros_add;
    cnt_add[CNT_UNCORR]      = CNT_ADD_W'(uncorrectable_block);
    cnt_add[CNT_LOF_FRAMES]  = CNT_ADD_W'(lof_frame);
    cnt_add[CNT_DECODE_DROP] = decode_drop_add;
    cnt_add[CNT_LOF]         = CNT_ADD_W'(align_loss);
    cnt_add[CNT_LOM]         = CNT_ADD_W'(lom);
    cnt_add[CNT_HDR_ERR]     = CNT_ADD_W'(hdr_err);
    cnt_add[CNT_PRBS_ERR]    = prbs_err_add;
    cnt_add[CNT_BIP_ERR]     = CNT_ADD_W'(bip_err_add);
    cnt_add[CNT_TX_UNDERRUN] = CNT_ADD_W'(tx_underrun);
    cnt_add[CNT_TX_FRAMES]   = CNT_ADD_W'(tx_frame_start);
    cnt_add[CNT_RX_FRAMES]   = CNT_ADD_W'(rx_block_out);
    cnt_add[CNT_TX_WORDS]    = CNT_ADD_W'(tx_word_taken);
    cnt_add[CNT_RX_WORDS]    = CNT_ADD_W'(rx_word_out);
  end

  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_SYNC]           = align_sync_gained;
    irq_set[IRQ_LOF]            = align_loss;
    irq_set[IRQ_LOM]            = lom;
    irq_set[IRQ_HDR_ERROR]      = hdr_err;
    irq_set[IRQ_UNCORRECTABLE]  = rx_block_uncorrectable;
    irq_set[IRQ_TX_UNDERRUN]    = tx_underrun;
    irq_set[IRQ_RX_MODE_CHANGE] = rx_mode_change;
    irq_set[IRQ_PRBS_ERROR]     = prbs_error;
    irq_set[IRQ_PRBS_LOSS]      = prbs_lock_loss;
  end

  // RECEIVE CONFIGURATION APPLY
  // The receive set applies at a receive frame start, or at once out of sync.
  assign rx_apply = rx_pending && (align_frame_start || !align_sync);

  // REMOTE ALARMS
  always_ff @(posedge i_clk) begin
    if (!glue_rst_n_r) begin
      remote_uncorrectable_r <= 1'b0;
    end else if (rx_block_uncorrectable) begin
      remote_uncorrectable_r <= 1'b1;
    end else if (tx_frame_start) begin
      remote_uncorrectable_r <= 1'b0;
    end
  end

  // TRANSMIT PATH
  msn_tx_ingress u_tx_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (tx_ingress_rst_n_r),
      .i_srst      (tx_srst),
      .i_tx_tdata  (i_tx_tdata),
      .i_tx_tvalid (i_tx_tvalid),
      .o_tx_tready (ingress_tready),
      .o_level     (ingress_level),
      .o_head_valid(ingress_head_valid),
      .o_head_data (ingress_head_data),
      .i_pop       (ingress_pop),
      .o_word_taken(tx_word_taken)
  );

  msn_frame_builder u_frame_builder (
      .i_clk                 (i_clk),
      .i_rst_n               (frame_builder_rst_n_r),
      .i_srst                (tx_srst),
      .i_level               (ingress_level),
      .i_head_valid          (ingress_head_valid),
      .i_head_data           (ingress_head_data),
      .o_pop                 (ingress_pop),
      .i_cfg_active          (tx_active),
      .i_cfg_pending         (tx_pending),
      .o_cfg_apply           (tx_apply),
      .i_remote_defect       (!align_sync),
      .i_remote_uncorrectable(remote_uncorrectable_r),
      .o_beat_valid          (build_valid),
      .i_beat_ready          (build_ready),
      .o_beat_data           (build_data),
      .o_beat                (build_beat),
      .o_frame_start         (tx_frame_start),
      .o_drain               (tx_drain),
      .o_line_mode           (tx_line_mode)
  );

  msn_hd_encoder u_hd_encoder (
      .i_clk        (i_clk),
      .i_rst_n      (encoder_rst_n_r),
      .i_srst       (tx_srst),
      .i_beat_valid (build_valid),
      .o_beat_ready (build_ready),
      .i_beat_data  (build_data),
      .i_beat       (build_beat),
      .o_coded_valid(coded_valid),
      .i_coded_ready(coded_ready),
      .o_coded_data (coded_data),
      .o_coded_beat (coded_beat)
  );

  msn_tx_gearbox #(
      .LINE_W(HD_LINE_W)
  ) u_tx_gearbox (
      .i_clk       (i_clk),
      .i_rst_n     (tx_gearbox_rst_n_r),
      .i_srst      (tx_srst),
      .i_beat_valid(coded_valid),
      .o_beat_ready(coded_ready),
      .i_beat_data (coded_data),
      .i_beat      (coded_beat),
      .o_line_data (o_tx_line_data),
      .o_line_valid(gearbox_line_valid),
      .i_line_ready(i_tx_line_ready),
      .o_underrun  (tx_underrun)
  );

  // RECEIVE PATH
  msn_rx_aligner #(
      .BUILD_SD(1'b0)
  ) u_rx_aligner (
      .i_clk        (i_clk),
      .i_rst_n      (rx_aligner_rst_n_r),
      .i_srst       (rx_srst),
      .i_line_data  (i_rx_line_data),
      .i_line_valid (i_rx_line_valid),
      .i_tol        (rx_active.tol),
      .i_len_update (len_update),
      .i_len_m_sel  (len_m_sel),
      .o_data       (align_data),
      .o_valid      (align_valid),
      .o_frame_start(align_frame_start),
      .o_frame_pos  (align_frame_pos),
      .o_sync       (align_sync),
      .o_m_sel      (align_m_sel),
      .o_state      (align_state),
      .o_rotation   (align_rotation),
      .o_loss       (align_loss),
      .o_sync_gained(align_sync_gained)
  );

  msn_rx_deframer u_rx_deframer (
      .i_clk          (i_clk),
      .i_rst_n        (rx_deframer_rst_n_r),
      .i_srst         (rx_srst),
      .i_data         (align_data),
      .i_valid        (align_valid),
      .i_frame_start  (align_frame_start),
      .i_frame_pos    (align_frame_pos),
      .i_sync         (align_sync),
      .i_m_sel        (align_m_sel),
      .i_loss         (align_loss),
      .o_len_update   (len_update),
      .o_len_m_sel    (len_m_sel),
      .o_beat_valid   (block_valid),
      .o_beat_data    (block_data),
      .o_beat         (block_beat),
      .o_beat_hdr_err (block_hdr_err),
      .o_hdr_decided  (hdr_decided),
      .o_hdr_err      (hdr_err),
      .o_lom          (lom),
      .o_mode_change  (rx_mode_change),
      .o_rx_mode      (rx_mode),
      .o_rx_mode_valid(rx_mode_valid)
  );

  msn_hd_decoder #(
      .E(ENGINES)
  ) u_hd_decoder (
      .i_clk          (i_clk),
      .i_rst_n        (decoder_rst_n_r),
      .i_srst         (rx_srst),
      .i_frame_start  (align_frame_start),
      .i_sync         (align_sync),
      .i_loss         (align_loss),
      .i_beat_valid   (block_valid),
      .i_beat_data    (block_data),
      .i_beat         (block_beat),
      .i_beat_hdr_err (block_hdr_err),
      .i_beat_stamp   (block_stamp),
      .i_mode_notice  (rx_mode_change),
      .i_notice_mode  (rx_mode),
      .i_hdr_decided  (hdr_decided),
      .i_cfg_window   (rx_request.window),
      .i_cfg_passes   (rx_request.passes),
      .o_cfg_wait     (rx_cfg_wait),
      .o_cfg_take     (rx_cfg_take),
      .o_cfg_idle     (rx_cfg_idle),
      .o_beat_valid   (decoded_valid),
      .o_beat_data    (decoded_data),
      .o_beat         (decoded_beat),
      .o_beat_hdr_err (decoded_hdr_err),
      .o_beat_stamp   (decoded_stamp),
      .o_corr_ones    (corr_ones_add),
      .o_corr_zeros   (corr_zeros_add),
      .o_uncorrectable(uncorrectable_block),
      .o_decode_drop  (decode_drop_add),
      .o_lof_frame    (lof_frame)
  );

  msn_rx_egress u_rx_egress (
      .i_clk          (i_clk),
      .i_rst_n        (rx_egress_rst_n_r),
      .i_srst         (rx_srst),
      .i_beat_valid   (decoded_valid),
      .i_beat_data    (decoded_data),
      .i_beat         (decoded_beat),
      .i_beat_hdr_err (decoded_hdr_err),
      .o_rx_tdata     (o_rx_tdata),
      .o_rx_tvalid    (egress_tvalid),
      .o_rx_tuser     (o_rx_tuser),
      .o_payload_word (payload_word),
      .o_payload_valid(payload_valid),
      .o_word_out     (rx_word_out),
      .o_block_out    (rx_block_out),
      .o_bip_err_add  (bip_err_add),
      .o_oh_user      (rx_oh_user),
      .o_oh_status    (rx_oh_status),
      .o_fifo_level   (egress_level)
  );

  assign rx_block_uncorrectable = uncorrectable_block;

  msn_rx_latency u_rx_latency (
      .i_clk        (i_clk),
      .i_rst_n      (rx_latency_rst_n_r),
      .i_srst       (rx_srst),
      .i_valid      (align_valid),
      .i_frame_start(align_frame_start),
      .i_frame_pos  (align_frame_pos),
      .o_block_stamp(block_stamp),
      .i_out_first  (decoded_valid && decoded_beat.first),
      .i_out_stamp  (decoded_stamp),
      .i_block_out  (rx_block_out),
      .i_block_count(rx_oh_status[SLOT_W-1:0]),
      .i_word_out   (rx_word_out),
      .o_latency    (latency)
  );

  // PRBS31 CHECK
  msn_prbs_checker u_prbs_checker (
      .i_clk      (i_clk),
      .i_rst_n    (prbs_checker_rst_n_r),
      .i_srst     (rx_srst),
      .i_enable   (rx_active.prbs_check_en),
      .i_valid    (payload_valid),
      .i_word     (payload_word),
      .o_err_add  (prbs_err_add),
      .o_error    (prbs_error),
      .o_lock     (prbs_lock),
      .o_lock_loss(prbs_lock_loss)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  ap_tx_apply_pending :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n_r) tx_apply |-> tx_pending);
  ap_rx_apply_pending :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n_r) rx_apply |-> rx_pending);

  // While blocks are in the window the decoder runs on the W of RX_ACTIVE, and it waits for
  // another W exactly while the register block holds a set for an empty window. The disable covers
  // only the cycles in reset, so the cycle read by $past must be out of reset too. The formatter is
  // kept off because it splits the $past call over lines.
  // verilog_format: off
  ap_rx_window_in_force :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n_r)
                   !rx_cfg_idle && $past(glue_rst_n_r && !rx_cfg_idle)
                   |-> rx_cfg_wait == (rx_request.window != rx_active.window));
  // verilog_format: on
`endif

endmodule
