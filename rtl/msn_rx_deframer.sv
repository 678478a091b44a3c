// Receive deframer from line words to block beats.
module msn_rx_deframer
  import msn_pkg::*;
#(
    parameter  bit BUILD_SD = 1'b0,
    localparam int LINE_W   = BUILD_SD ? SD_RX_LINE_W : HD_LINE_W,
    localparam int OUT_W    = BUILD_SD ? SD_SOFT_BEAT_W : BEAT_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_srst,
    input  logic     [    LINE_W-1:0] i_data,
    input  logic                      i_valid,
    input  logic                      i_frame_start,
    input  logic     [LINE_POS_W-1:0] i_frame_pos,
    input  logic                      i_sync,
    input  m_sel_e                    i_m_sel,
    input  logic                      i_loss,
    output logic                      o_len_update,
    output m_sel_e                    o_len_m_sel,
    output logic                      o_beat_valid,
    output logic     [     OUT_W-1:0] o_beat_data,
    output rx_beat_t                  o_beat,
    output logic                      o_beat_hdr_err,
    output logic                      o_hdr_decided,
    output logic                      o_hdr_err,
    output logic                      o_lom,
    output logic                      o_mode_change,
    output mode_t                     o_rx_mode,
    output logic                      o_rx_mode_valid
);

  // The header decision must be ready when the first beat of its block leaves the gearbox.
  localparam int GEARBOX_DELAY = 2;
  localparam int SHIFT_W = 11;
  localparam int OFFSET_W = 11;
  localparam int CODE_W = HDR_W - ALIGN_W;
  localparam int ERR_W = 3;

  // An SD sample is {sign, reliability}. Each bit plane runs through its own gearbox lane, and
  // the header is read from the sign plane.
  localparam int PLANES = BUILD_SD ? SD_SAMPLE_W : 1;
  localparam int WORD_BITS = BUILD_SD ? SD_LINE_SAMPLES : HD_LINE_W;
  localparam int SIGN_PLANE = PLANES - 1;
  localparam m_sel_e RESET_M = BUILD_SD ? MODE_RESET_SD.m_sel : MODE_RESET.m_sel;

  // CONTROL
  logic                  step_valid;
  logic   [ SHIFT_W-1:0] step_shift;
  logic                  step_restart;
  logic                  step_beat;
  logic                  step_header;
  m_sel_e                step_m_sel;
  logic   [   ROW_W-1:0] step_row;
  logic                  step_first;
  logic                  step_last;
  logic                  step_tag;
  logic                  hdr_take;
  logic   [OFFSET_W-1:0] hdr_offset;
  logic                  frame_begin;
  logic                  frame_restart;
  m_sel_e                frame_m_sel;
  logic                  frame_tag;
  logic                  start_unexpected;

  msn_rx_deframe_ctrl #(
      .LINE_W (WORD_BITS),
      .RESET_M(RESET_M)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst            (i_srst),
      .i_valid           (i_valid),
      .i_frame_start     (i_frame_start),
      .i_frame_pos       (i_frame_pos),
      .i_sync            (i_sync),
      .i_m_sel           (i_m_sel),
      .i_len_update      (o_len_update),
      .i_len_m_sel       (o_len_m_sel),
      .o_step_valid      (step_valid),
      .o_step_shift      (step_shift),
      .o_step_restart    (step_restart),
      .o_step_beat       (step_beat),
      .o_step_header     (step_header),
      .o_step_m_sel      (step_m_sel),
      .o_step_row        (step_row),
      .o_step_first      (step_first),
      .o_step_last       (step_last),
      .o_step_tag        (step_tag),
      .o_hdr_take        (hdr_take),
      .o_hdr_offset      (hdr_offset),
      .o_frame_begin     (frame_begin),
      .o_frame_restart   (frame_restart),
      .o_frame_m_sel     (frame_m_sel),
      .o_frame_tag       (frame_tag),
      .o_start_unexpected(start_unexpected)
  );

  // INPUT REGISTER
  logic                  word_valid_r;
  logic   [  LINE_W-1:0] word_r;
  logic                  step_valid_r;
  logic   [ SHIFT_W-1:0] step_shift_r;
  logic                  step_restart_r;
  logic                  step_beat_r;
  logic                  step_header_r;
  m_sel_e                step_m_sel_r;
  logic   [   ROW_W-1:0] step_row_r;
  logic                  step_first_r;
  logic                  step_last_r;
  logic                  step_tag_r;
  logic                  hdr_take_r;
  logic   [OFFSET_W-1:0] hdr_offset_r;
  logic                  hdr_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      word_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      hdr_take_r   <= 1'b0;
    end else begin
      word_valid_r <= i_valid;
      step_valid_r <= step_valid;
      hdr_take_r   <= hdr_take;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r         <= i_data;
    step_shift_r   <= step_shift;
    step_restart_r <= step_restart;
    step_beat_r    <= step_beat;
    step_header_r  <= step_header;
    step_m_sel_r   <= step_m_sel;
    step_row_r     <= step_row;
    step_first_r   <= step_first;
    step_last_r    <= step_last;
    step_tag_r     <= step_tag;
    hdr_offset_r   <= hdr_offset;
    hdr_tag_r      <= frame_tag;
  end

  // BIT PLANES
  logic   [PLANES-1:0][WORD_BITS-1:0] plane_word;
  m_sel_e                             gearbox_m_sel_in;

  for (genvar k = 0; k < WORD_BITS; k++) begin : g_word_sample
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      assign plane_word[p][k] = word_r[PLANES*k+p];
    end
  end

  // The SD build has one frame length, so its lanes are built for m = 256 only.
  if (BUILD_SD) begin : g_sd_length
    assign gearbox_m_sel_in = M_256;
  end else begin : g_hd_length
    assign gearbox_m_sel_in = step_m_sel_r;
  end

  // GEARBOX
  logic                            gearbox_valid;
  logic   [PLANES-1:0][BEAT_W-1:0] gearbox_data;
  m_sel_e                          gearbox_m_sel;
  logic   [ ROW_W-1:0]             gearbox_row;
  logic                            gearbox_first;
  logic                            gearbox_last;
  logic                            gearbox_tag;

  msn_rx_deframe_gearbox #(
      .DELAY (GEARBOX_DELAY),
      .LINE_W(WORD_BITS),
      .PLANES(PLANES)
  ) u_gearbox (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_srst   (i_srst),
      .i_valid  (step_valid_r),
      .i_data   (plane_word),
      .i_shift  (step_shift_r),
      .i_restart(step_restart_r),
      .i_beat   (step_beat_r),
      .i_header (step_header_r),
      .i_m_sel  (gearbox_m_sel_in),
      .i_row    (step_row_r),
      .i_first  (step_first_r),
      .i_last   (step_last_r),
      .i_tag    (step_tag_r),
      .o_valid  (gearbox_valid),
      .o_data   (gearbox_data),
      .o_m_sel  (gearbox_m_sel),
      .o_row    (gearbox_row),
      .o_first  (gearbox_first),
      .o_last   (gearbox_last),
      .o_tag    (gearbox_tag)
  );

  // HEADER DECODE
  logic                     code_valid;
  logic        [CODE_W-1:0] code;
  logic                     code_tag;
  logic                     hdr_valid;
  logic                     hdr_ok;
  hdr_fields_t              hdr_fields;
  logic        [ ERR_W-1:0] hdr_errors;
  logic                     hdr_tag;

  msn_rx_deframe_hdr_extract #(
      .LINE_W(WORD_BITS)
  ) u_hdr_extract (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_srst  (i_srst),
      .i_valid (word_valid_r),
      .i_data  (plane_word[SIGN_PLANE]),
      .i_take  (hdr_take_r),
      .i_offset(hdr_offset_r),
      .i_tag   (hdr_tag_r),
      .o_valid (code_valid),
      .o_code  (code),
      .o_tag   (code_tag)
  );

  msn_hdr_decoder #(
      .TAG_W(1)
  ) u_hdr_decoder (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n && !i_srst),
      .i_valid (code_valid),
      .i_code  (code),
      .i_tag   (code_tag),
      .o_valid (hdr_valid),
      .o_ok    (hdr_ok),
      .o_fields(hdr_fields),
      .o_errors(hdr_errors),
      .o_tag   (hdr_tag)
  );

  // TRACKER
  logic              info_valid;
  logic              info_emit;
  mode_t             info_mode;
  logic  [MFI_W-1:0] info_mfi;
  logic              info_chain_start;
  logic              info_linked;
  logic              info_hdr_err;
  logic              info_tag;

  msn_rx_deframe_tracker #(
      .BUILD_SD(BUILD_SD)
  ) u_tracker (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_srst            (i_srst),
      .i_sync            (i_sync),
      .i_loss            (i_loss),
      .i_frame_begin     (frame_begin),
      .i_frame_restart   (frame_restart),
      .i_frame_m_sel     (frame_m_sel),
      .i_frame_tag       (frame_tag),
      .i_hdr_valid       (hdr_valid),
      .i_hdr_ok          (hdr_ok),
      .i_hdr_fields      (hdr_fields),
      .i_hdr_tag         (hdr_tag),
      .o_info_valid      (info_valid),
      .o_info_emit       (info_emit),
      .o_info_mode       (info_mode),
      .o_info_mfi        (info_mfi),
      .o_info_chain_start(info_chain_start),
      .o_info_linked     (info_linked),
      .o_info_hdr_err    (info_hdr_err),
      .o_info_tag        (info_tag),
      .o_len_update      (o_len_update),
      .o_len_m_sel       (o_len_m_sel),
      .o_hdr_err         (o_hdr_err),
      .o_lom             (o_lom),
      .o_mode_change     (o_mode_change),
      .o_rx_mode         (o_rx_mode),
      .o_rx_mode_valid   (o_rx_mode_valid)
  );

  // Flags each header decision in the cycle its fields reach the tracker outputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) o_hdr_decided <= 1'b0;
    else o_hdr_decided <= hdr_valid;
  end

  // BEAT OUTPUT
  // The first beat of a block takes the newest decision and later beats keep it.
  logic              block_emit_r;
  mode_t             block_mode_r;
  logic  [MFI_W-1:0] block_mfi_r;
  logic              block_chain_start_r;
  logic              block_linked_r;
  logic              block_hdr_err_r;
  logic              decision_ready;
  logic              beat_emit;
  mode_t             beat_mode;
  logic  [MFI_W-1:0] beat_mfi;
  logic              beat_chain_start;
  logic              beat_linked;
  logic              beat_hdr_err;

  always_comb begin
    decision_ready = info_valid && (info_tag == gearbox_tag);
    if (gearbox_first) begin
      beat_emit = decision_ready && info_emit;
      beat_mode = info_mode;
      beat_mfi = info_mfi;
      beat_chain_start = info_chain_start;
      beat_linked = info_linked;
      beat_hdr_err = info_hdr_err;
    end else begin
      beat_emit = block_emit_r;
      beat_mode = block_mode_r;
      beat_mfi = block_mfi_r;
      beat_chain_start = block_chain_start_r;
      beat_linked = block_linked_r;
      beat_hdr_err = block_hdr_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) block_emit_r <= 1'b0;
    else if (gearbox_valid && gearbox_first) block_emit_r <= beat_emit;
  end

  always_ff @(posedge i_clk) begin
    if (gearbox_valid && gearbox_first) begin
      block_mode_r        <= beat_mode;
      block_mfi_r         <= beat_mfi;
      block_chain_start_r <= beat_chain_start;
      block_linked_r      <= beat_linked;
      block_hdr_err_r     <= beat_hdr_err;
    end
  end

  always_comb begin
    o_beat_valid = gearbox_valid && beat_emit;
    o_beat_hdr_err = beat_hdr_err;
    o_beat = '{
        first: gearbox_first,
        last: gearbox_last,
        linked: beat_linked,
        chain_start: beat_chain_start,
        uncorrectable: 1'b0,
        mode: beat_mode,
        mfi: beat_mfi,
        row: gearbox_row
    };
  end

  // SAMPLES BACK IN BEAT ORDER
  for (genvar k = 0; k < BEAT_W; k++) begin : g_beat_sample
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      assign o_beat_data[PLANES*k+p] = gearbox_data[p][k];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_decision_before_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   gearbox_valid && gearbox_first |-> decision_ready);

  a_mode_matches_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_beat_valid |-> o_beat.mode.m_sel == gearbox_m_sel);

  a_start_where_predicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) !start_unexpected);

  a_build_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   step_valid_r && BUILD_SD |-> step_m_sel_r == M_256);

  a_header_within_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   hdr_valid && hdr_ok |-> hdr_errors <= ERR_W'(3));

  // A loss is flagged with the word that ends the alignment word of its frame, so it reaches the
  // tracker ahead of that frame's header. A loss between a decision and the first beat of its
  // block would let the block of the loss frame through.
  logic block_waits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) block_waits_r <= 1'b0;
    else if (gearbox_valid && gearbox_first) block_waits_r <= 1'b0;
    else if (o_hdr_decided && info_emit) block_waits_r <= 1'b1;
  end

  a_loss_before_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_loss |-> !block_waits_r && !(o_hdr_decided && info_emit));
`endif

endmodule
