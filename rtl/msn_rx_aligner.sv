// Receive aligner with derotation, alignment word search and frame tracking on the line words.
module msn_rx_aligner
  import msn_pkg::*;
#(
    parameter  bit BUILD_SD = 1'b0,
    localparam int LINE_W   = BUILD_SD ? SD_RX_LINE_W : HD_LINE_W,
    localparam int ROT_W    = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // LINE
    input logic [LINE_W-1:0] i_line_data,
    input logic              i_line_valid,

    // CONFIGURATION AND DEFRAMER REQUESTS
    input logic   [TOL_W-1:0] i_tol,
    input logic               i_len_update,
    input m_sel_e             i_len_m_sel,

    // ALIGNED WORDS
    output logic         [    LINE_W-1:0] o_data,
    output logic                          o_valid,
    output logic                          o_frame_start,
    output logic         [LINE_POS_W-1:0] o_frame_pos,
    output logic                          o_sync,
    output m_sel_e                        o_m_sel,
    output align_state_e                  o_state,
    output logic         [     ROT_W-1:0] o_rotation,     // 0, 90, 180, 270 degrees
    output logic                          o_loss,
    output logic                          o_sync_gained
);

  localparam int LATENCY = 5;  // cycles from i_line_valid to o_valid
  localparam int WORD_BITS = BUILD_SD ? SD_LINE_SAMPLES : HD_LINE_W;
  localparam int NUM_STREAMS = BUILD_SD ? 1 : 2;
  localparam int TAIL_W = ALIGN_W - 1;
  localparam int SEARCH_W = WORD_BITS + TAIL_W;
  localparam int WORD_IDX_W = 9;  // valid words, wraps well past the longest frame
  localparam int SEARCH_STAGES = 3;
  localparam int TARGET_DELAY = 2;  // cycles the search stage reads the check position late

  // DEROTATION
  function automatic logic [HD_LINE_W-1:0] quadrature(logic [HD_LINE_W-1:0] word);
    logic [HD_LINE_W-1:0] turned;
    for (int symbol = 0; symbol < HD_LINE_W / 2; symbol++) begin
      turned[2*symbol]   = word[2*symbol+1];
      turned[2*symbol+1] = ~word[2*symbol];
    end
    return turned;
  endfunction

  function automatic logic [LINE_W-1:0] sign_mask();
    logic [LINE_W-1:0] mask;
    mask = '0;
    for (int sample_idx = 0; sample_idx < SD_LINE_SAMPLES; sample_idx++) begin
      mask[SD_SAMPLE_W*sample_idx+SD_SAMPLE_W-1] = 1'b1;
    end
    return mask;
  endfunction

  // INPUT REGISTER (STAGE 1)
  logic [    LINE_W-1:0] word_r1;
  logic                  valid_r1;
  logic [WORD_IDX_W-1:0] idx_r1;
  logic [WORD_IDX_W-1:0] next_idx_r;

  always_ff @(posedge i_clk) begin
    word_r1 <= i_line_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      valid_r1   <= 1'b0;
      idx_r1     <= '0;
      next_idx_r <= '0;
    end else begin
      valid_r1 <= i_line_valid;
      if (i_line_valid) begin
        idx_r1     <= next_idx_r;
        next_idx_r <= next_idx_r + WORD_IDX_W'(1);
      end
    end
  end

  // SEARCH STREAMS
  logic [NUM_STREAMS-1:0][WORD_BITS-1:0] stream;
  logic [NUM_STREAMS-1:0][   TAIL_W-1:0] tail_r;
  logic [NUM_STREAMS-1:0][ SEARCH_W-1:0] window;

  if (BUILD_SD) begin : g_sign
    for (genvar sample_idx = 0; sample_idx < SD_LINE_SAMPLES; sample_idx++) begin : g_sample
      assign stream[0][sample_idx] = word_r1[SD_SAMPLE_W*sample_idx+SD_SAMPLE_W-1];
    end
  end else begin : g_quadrature
    assign stream[0] = word_r1;
    assign stream[1] = quadrature(word_r1);
  end

  for (genvar idx = 0; idx < NUM_STREAMS; idx++) begin : g_window
    assign window[idx] = {stream[idx], tail_r[idx]};
  end

  always_ff @(posedge i_clk) begin
    if (valid_r1) begin
      for (int idx = 0; idx < NUM_STREAMS; idx++) begin
        tail_r[idx] <= stream[idx][WORD_BITS-1-:TAIL_W];
      end
    end
  end

  // CHECK POSITION OF THIS WORD
  logic                  target_valid;
  logic [WORD_IDX_W-1:0] target_idx;
  logic [LINE_POS_W-1:0] target_pos;
  logic                  check_en_p2;
  logic [     ROT_W-1:0] target_rot;
  logic [     ROT_W-1:0] rotation;

  assign check_en_p2 = valid_r1 && target_valid && idx_r1 == target_idx;

  // HUNT AND CHECK (STAGES 2 TO 4)
  logic                  hunt_hit;
  logic [LINE_POS_W-1:0] hunt_pos;
  logic [     ROT_W-1:0] hunt_rot;
  logic                  inside_hit;
  logic [LINE_POS_W-1:0] inside_pos;
  logic [     ROT_W-1:0] inside_rot;
  logic                  check_good;

  msn_rx_align_hunt #(
      .BUILD_SD(BUILD_SD)
  ) u_hunt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_window    (window),
      .o_hit       (hunt_hit),
      .o_pos       (hunt_pos),
      .o_rot       (hunt_rot),
      .o_inside_hit(inside_hit),
      .o_inside_pos(inside_pos),
      .o_inside_rot(inside_rot)
  );

  msn_rx_align_check #(
      .BUILD_SD(BUILD_SD)
  ) u_check (
      .i_clk   (i_clk),
      .i_window(window),
      .i_pos   (target_pos),
      .i_rot   (target_rot),
      .i_tol   (i_tol),
      .o_good  (check_good)
  );

  // WORDS ALONG THE SEARCH STAGES
  logic [    LINE_W-1:0] word_r2;
  logic [    LINE_W-1:0] word_r3;
  logic [    LINE_W-1:0] word_r4;
  logic [WORD_IDX_W-1:0] idx_r2;
  logic [WORD_IDX_W-1:0] idx_r3;
  logic [WORD_IDX_W-1:0] idx_r4;
  logic                  valid_r2;
  logic                  valid_r3;
  logic                  valid_r4;
  logic                  check_en_r2;
  logic                  check_en_r3;
  logic                  check_en_r4;

  always_ff @(posedge i_clk) begin
    word_r2 <= word_r1;
    word_r3 <= word_r2;
    word_r4 <= word_r3;
    idx_r2  <= idx_r1;
    idx_r3  <= idx_r2;
    idx_r4  <= idx_r3;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      valid_r2    <= 1'b0;
      valid_r3    <= 1'b0;
      valid_r4    <= 1'b0;
      check_en_r2 <= 1'b0;
      check_en_r3 <= 1'b0;
      check_en_r4 <= 1'b0;
    end else begin
      valid_r2    <= valid_r1;
      valid_r3    <= valid_r2;
      valid_r4    <= valid_r3;
      check_en_r2 <= check_en_p2;
      check_en_r3 <= check_en_r2;
      check_en_r4 <= check_en_r3;
    end
  end

  // DECISION (STAGE 5)
  logic derotate;

  msn_rx_align_ctrl #(
      .BUILD_SD  (BUILD_SD),
      .WORD_IDX_W(WORD_IDX_W),
      .LOOKAHEAD (SEARCH_STAGES + TARGET_DELAY)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_srst        (i_srst),
      .i_valid       (valid_r4),
      .i_idx         (idx_r4),
      .i_hunt_hit    (hunt_hit),
      .i_hunt_pos    (hunt_pos),
      .i_hunt_rot    (hunt_rot),
      .i_inside_hit  (inside_hit),
      .i_inside_pos  (inside_pos),
      .i_inside_rot  (inside_rot),
      .i_check_en    (check_en_r4),
      .i_check_good  (check_good),
      .i_len_update  (i_len_update),
      .i_len_m_sel   (i_len_m_sel),
      .o_target_valid(target_valid),
      .o_target_idx  (target_idx),
      .o_target_pos  (target_pos),
      .o_target_rot  (target_rot),
      .o_derotate    (derotate),
      .o_valid       (o_valid),
      .o_frame_start (o_frame_start),
      .o_frame_pos   (o_frame_pos),
      .o_sync        (o_sync),
      .o_m_sel       (o_m_sel),
      .o_state       (o_state),
      .o_rotation    (rotation),
      .o_loss        (o_loss),
      .o_sync_gained (o_sync_gained)
  );

  assign o_rotation = rotation;

  // OUTPUT WORD
  // The rotation only changes on a hunt hit, so it is stable whenever the word is derotated.
  logic [LINE_W-1:0] data_out;

  if (BUILD_SD) begin : g_sd_out
    assign data_out = (derotate && rotation[1]) ? word_r4 ^ sign_mask() : word_r4;
  end else begin : g_hd_out
    logic [LINE_W-1:0] turned;

    assign turned   = (derotate && rotation[0]) ? quadrature(word_r4) : word_r4;
    assign data_out = (derotate && rotation[1]) ? ~turned : turned;
  end

  always_ff @(posedge i_clk) begin
    o_data <= data_out;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic               in_reset;
  logic [LATENCY-1:0] expect_valid_r;
  logic [  ROT_W-1:0] rotation_last_r;

  assign in_reset = !i_rst_n || i_srst;

  always_ff @(posedge i_clk) begin
    if (in_reset) begin
      expect_valid_r <= '0;
    end else begin
      expect_valid_r <= {expect_valid_r[LATENCY-2:0], i_line_valid};
    end
    rotation_last_r <= o_rotation;
  end

  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == expect_valid_r[LATENCY-1];
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency);

  property p_frame_start_in_sync;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_frame_start |-> o_valid && o_sync && 32'(o_frame_pos) < WORD_BITS;
  endproperty
  a_frame_start_in_sync :
  assert property (p_frame_start_in_sync);

  property p_gain_marks_sync;
    @(posedge i_clk) disable iff (!i_rst_n) o_sync_gained |-> o_valid && o_sync;
  endproperty
  a_gain_marks_sync :
  assert property (p_gain_marks_sync);

  property p_loss_leaves_sync;
    @(posedge i_clk) disable iff (!i_rst_n) o_loss |-> o_valid && !o_sync && o_state != ALIGN_SYNC;
  endproperty
  a_loss_leaves_sync :
  assert property (p_loss_leaves_sync);

  property p_silent_in_reset;
    @(posedge i_clk) in_reset |=> !o_valid && o_state == ALIGN_HUNT;
  endproperty
  a_silent_in_reset :
  assert property (p_silent_in_reset);

  property p_rotation_held_in_sync;
    @(posedge i_clk) disable iff (in_reset) o_sync |=> o_rotation == rotation_last_r;
  endproperty
  a_rotation_held_in_sync :
  assert property (p_rotation_held_in_sync);

  if (BUILD_SD) begin : g_sd_assert
    property p_sd_inversion_only;
      @(posedge i_clk) disable iff (!i_rst_n) !o_rotation[0];
    endproperty
    a_sd_inversion_only :
    assert property (p_sd_inversion_only);
  end
`endif

endmodule
