// Bit error count of the alignment word at the one position checked per frame.
module msn_rx_align_check
  import msn_pkg::*;
#(
    parameter  bit BUILD_SD    = 1'b0,
    localparam int WORD_BITS   = BUILD_SD ? SD_LINE_SAMPLES : HD_LINE_W,
    localparam int NUM_STREAMS = BUILD_SD ? 1 : 2,
    localparam int SEARCH_W    = WORD_BITS + ALIGN_W - 1,
    localparam int ROT_W       = 2
) (
    input logic i_clk,

    // SEARCH STAGE
    input logic [NUM_STREAMS-1:0][SEARCH_W-1:0] i_window,
    input logic [ LINE_POS_W-1:0]               i_pos,
    input logic [      ROT_W-1:0]               i_rot,
    input logic [      TOL_W-1:0]               i_tol,

    // RESULT, THREE CYCLES LATER
    output logic o_good
);

  localparam int NUM_BYTES = ALIGN_W / 8;
  localparam int BYTE_COUNT_W = 4;
  localparam int ERROR_W = $clog2(ALIGN_W + 1);

  // STAGE 2: EXTRACT THE CANDIDATE
  logic [ALIGN_W-1:0] word_p2;
  logic [ALIGN_W-1:0] word_r2;
  logic               invert_r2;

  if (BUILD_SD) begin : g_sign
    localparam int SD_POS_W = $clog2(SEARCH_W);

    // verilator lint_off UNUSEDSIGNAL
    logic [LINE_POS_W-1:0] pos;  // sample positions stay below 640
    logic [     ROT_W-1:0] rot;  // no quadrature rotation on the sign bits
    // verilator lint_on UNUSEDSIGNAL

    assign pos     = i_pos;
    assign rot     = i_rot;
    assign word_p2 = i_window[0][pos[SD_POS_W-1:0]+:ALIGN_W];
  end else begin : g_quadrature
    assign word_p2 = i_rot[0] ? i_window[1][i_pos+:ALIGN_W] : i_window[0][i_pos+:ALIGN_W];
  end

  always_ff @(posedge i_clk) begin
    word_r2   <= word_p2;
    invert_r2 <= i_rot[1];
  end

  // STAGE 3: ERRORS PER BYTE
  logic [  ALIGN_W-1:0]                   error_bits;
  logic [ALIGN_W/2-1:0][             1:0] pair_count;
  logic [ALIGN_W/4-1:0][             2:0] quad_count;
  logic [NUM_BYTES-1:0][BYTE_COUNT_W-1:0] byte_count_p3;
  logic [NUM_BYTES-1:0][BYTE_COUNT_W-1:0] byte_count_r3;

  assign error_bits = word_r2 ^ ALIGN_WORD ^ {ALIGN_W{invert_r2}};

  always_comb begin
    for (int idx = 0; idx < ALIGN_W / 2; idx++) begin
      pair_count[idx] = 2'(error_bits[2*idx]) + 2'(error_bits[2*idx+1]);
    end
    for (int idx = 0; idx < ALIGN_W / 4; idx++) begin
      quad_count[idx] = 3'(pair_count[2*idx]) + 3'(pair_count[2*idx+1]);
    end
    for (int idx = 0; idx < NUM_BYTES; idx++) begin
      byte_count_p3[idx] = BYTE_COUNT_W'(quad_count[2*idx]) + BYTE_COUNT_W'(quad_count[2*idx+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    byte_count_r3 <= byte_count_p3;
  end

  // STAGE 4: TOTAL AGAINST THE TOLERANCE
  logic [NUM_BYTES/2-1:0][4:0] half_word_count;
  logic [NUM_BYTES/4-1:0][5:0] half_count;
  logic [    ERROR_W-1:0]      errors_p4;

  always_comb begin
    for (int idx = 0; idx < NUM_BYTES / 2; idx++) begin
      half_word_count[idx] = 5'(byte_count_r3[2*idx]) + 5'(byte_count_r3[2*idx+1]);
    end
    for (int idx = 0; idx < NUM_BYTES / 4; idx++) begin
      half_count[idx] = 6'(half_word_count[2*idx]) + 6'(half_word_count[2*idx+1]);
    end
    errors_p4 = ERROR_W'(half_count[0]) + ERROR_W'(half_count[1]);
  end

  always_ff @(posedge i_clk) begin
    o_good <= errors_p4 <= ERROR_W'(i_tol);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ALIGN_W == 64);
  end

  always_comb begin
    for (int idx = 0; idx < NUM_BYTES; idx++) begin
      if (!$isunknown(byte_count_p3[idx])) begin
        assert (byte_count_p3[idx] <= BYTE_COUNT_W'(8));
      end
    end
  end
`endif

endmodule
