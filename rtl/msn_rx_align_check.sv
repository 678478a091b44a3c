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

  // SELECT DECODE, ONE CYCLE AHEAD
  // The position is decoded a cycle before the word arrives into one select line per coarse
  // step, which keeps the fanout of each line small. This is safe because a check position
  // is set many words before its word reaches this stage.
  localparam int FINE_W = $clog2(ALIGN_W);
  localparam int NUM_COARSE = WORD_BITS / ALIGN_W;
  localparam int SLICE_W = 2 * ALIGN_W - 1;  // every fine offset of one coarse step

  logic [NUM_COARSE-1:0] coarse_sel_r;
  logic [    FINE_W-1:0] fine_r;
  logic                  invert_r;

  always_ff @(posedge i_clk) begin
    for (int coarse = 0; coarse < NUM_COARSE; coarse++) begin
      coarse_sel_r[coarse] <= i_pos[LINE_POS_W-1:FINE_W] == (LINE_POS_W - FINE_W)'(coarse);
    end
    fine_r   <= i_pos[FINE_W-1:0];
    invert_r <= i_rot[1];
  end

  // COARSE SELECT IN STEPS OF 64 BITS (STAGE 2)
  logic [NUM_STREAMS-1:0][SLICE_W-1:0] stream_slice;
  logic [    SLICE_W-1:0]              slice_r2;
  logic [     FINE_W-1:0]              fine_r2;
  logic                                invert_r2;

  always_comb begin
    stream_slice = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int coarse = 0; coarse < NUM_COARSE; coarse++) begin
        if (coarse_sel_r[coarse]) begin
          stream_slice[stream] |= i_window[stream][ALIGN_W*coarse+:SLICE_W];
        end
      end
    end
  end

  if (BUILD_SD) begin : g_sign
    // verilator lint_off UNUSEDSIGNAL
    logic quadrature;  // no quadrature rotation on the sign bits
    // verilator lint_on UNUSEDSIGNAL

    assign quadrature = i_rot[0];

    always_ff @(posedge i_clk) begin
      slice_r2 <= stream_slice[0];
    end
  end else begin : g_quadrature
    logic quadrature_r;

    always_ff @(posedge i_clk) begin
      quadrature_r <= i_rot[0];
      slice_r2     <= quadrature_r ? stream_slice[1] : stream_slice[0];
    end
  end

  always_ff @(posedge i_clk) begin
    fine_r2   <= fine_r;
    invert_r2 <= invert_r;
  end

  // FINE SELECT AND ERRORS PER BYTE (STAGE 3)
  logic [  ALIGN_W-1:0]                   candidate;
  logic [  ALIGN_W-1:0]                   error_bits;
  logic [ALIGN_W/2-1:0][             1:0] pair_count;
  logic [ALIGN_W/4-1:0][             2:0] quad_count;
  logic [NUM_BYTES-1:0][BYTE_COUNT_W-1:0] byte_count_p3;
  logic [NUM_BYTES-1:0][BYTE_COUNT_W-1:0] byte_count_r3;

  assign candidate  = slice_r2[{1'b0, fine_r2}+:ALIGN_W];
  assign error_bits = candidate ^ ALIGN_WORD ^ {ALIGN_W{invert_r2}};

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

  // TOTAL AGAINST THE TOLERANCE (STAGE 4)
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
