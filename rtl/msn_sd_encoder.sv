// Product-code encoder for the SD build, one beat per cycle with a four-stage pipeline.
module msn_sd_encoder
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_srst,
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic     [BEAT_W-1:0] i_beat_data,
    input  tx_beat_t              i_beat,
    output logic                  o_coded_valid,
    input  logic                  i_coded_ready,
    output logic     [BEAT_W-1:0] o_coded_data,
    output tx_beat_t              o_coded_beat
);

  localparam int ROWS_USED_W = ROW_W + 1;

  // PIPELINE CONTROL
  // Every stage moves together, so the column update sees the beats of a block in order. The
  // stall enable is the ready register of the output slice, because it reaches every flop of the
  // encoder. A bubble in stage 4 therefore waits too, which the two slice entries cover.
  logic reset_now;
  logic advance;
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;

  assign reset_now    = !i_rst_n || i_srst;
  assign o_beat_ready = advance && !reset_now;

  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= i_beat_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  // STAGE 1: INFORMATION BITS
  // Parity columns and rows past 238 are cleared, so whatever the builder left there is ignored.
  logic     [SD_ROWS-1:0] keep;
  sd_rows_t               info_rows;
  logic     [ BEAT_W-1:0] s1_data_nxt;
  logic     [ BEAT_W-1:0] s1_data_r;
  tx_beat_t               s1_beat_r;

  always_comb begin
    for (int k = 0; k < SD_ROWS; k++) begin
      keep[k]      = ROWS_USED_W'(i_beat.row) + ROWS_USED_W'(k) < ROWS_USED_W'(SD_K);
      info_rows[k] = '0;
      if (keep[k]) info_rows[k][SD_K-1:0] = i_beat_data[k*SD_N+:SD_K];
    end
    s1_data_nxt = i_beat.header ? i_beat_data : info_rows;
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_data_r <= s1_data_nxt;
      s1_beat_r <= i_beat;
    end
  end

  // STAGE 2: ROW HALF SUMS
  sd_row_parity_t              row_parity;
  logic           [BEAT_W-1:0] s2_data_r;
  tx_beat_t                    s2_beat_r;

  msn_sd_enc_row_parity u_row_parity (
      .i_clk    (i_clk),
      .i_advance(advance),
      .i_rows   (s1_data_r),
      .o_parity (row_parity)
  );

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_data_r <= s1_data_r;
      s2_beat_r <= s1_beat_r;
    end
  end

  // STAGE 3: ROW CODEWORDS
  // Rows past 238 hold no information, so their row parity is zero and they stay clear.
  sd_rows_t              s2_rows;
  sd_rows_t              coded_rows;
  logic     [BEAT_W-1:0] s3_data_nxt;
  logic     [BEAT_W-1:0] s3_data_r;
  tx_beat_t              s3_beat_r;

  assign s2_rows = s2_data_r;

  always_comb begin
    for (int k = 0; k < SD_ROWS; k++) begin
      coded_rows[k] = s2_rows[k];
      for (int e = 0; e < SD_BCH_PAR_W; e++) coded_rows[k][SD_N-2-e] = row_parity[k][e];
      coded_rows[k][SD_N-1] = row_parity[k][SD_EXT];
    end
    s3_data_nxt = s2_beat_r.header ? s2_data_r : coded_rows;
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s3_data_r <= s3_data_nxt;
      s3_beat_r <= s2_beat_r;
    end
  end

  // STAGE 4: COLUMN PARITY
  logic                  s3_block_move;
  sd_rows_t              s3_rows;
  sd_rows_t              parity_rows;
  logic     [BEAT_W-1:0] s4_data_r;
  tx_beat_t              s4_beat_r;

  assign s3_block_move = advance && s3_valid_r && !s3_beat_r.header;
  assign s3_rows       = s3_data_r;

  msn_sd_enc_column u_column (
      .i_clk        (i_clk),
      .i_advance    (advance),
      .i_s2_row     (s2_beat_r.row),
      .i_update     (s3_block_move),
      .i_rows       (s3_rows),
      .o_parity_rows(parity_rows)
  );

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s4_data_r <= s3_beat_r.header ? s3_data_r : (s3_data_r | parity_rows);
      s4_beat_r <= s3_beat_r;
    end
  end

  // OUTPUT SLICE
  msn_beat_skid #(
      .WIDTH($bits(tx_beat_t) + BEAT_W)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(s4_valid_r),
      .o_ready(advance),
      .i_data ({s4_beat_r, s4_data_r}),
      .o_valid(o_coded_valid),
      .i_ready(i_coded_ready),
      .o_data ({o_coded_beat, o_coded_data})
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                   accept;
  logic [ROWS_USED_W-1:0] row_expect_r;

  assign accept = i_beat_valid && o_beat_ready;

  always_ff @(posedge i_clk) begin
    if (reset_now) row_expect_r <= '0;
    else if (accept && !i_beat.header) begin
      row_expect_r <= i_beat.last ? '0 : ROWS_USED_W'(i_beat.row) + ROWS_USED_W'(SD_ROWS);
    end
  end

  // verilog_format: off
  a_output_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    o_coded_valid && !i_coded_ready
    |=> o_coded_valid && $stable(o_coded_data) && $stable(o_coded_beat))
  else $error("coded beat changed while stalled");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    i_beat_valid && !o_beat_ready
    |=> i_beat_valid && $stable(i_beat_data) && $stable(i_beat))
  else $error("input beat changed while stalled");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) reset_now |-> !o_beat_ready)
  else $error("beat accepted in reset");

  a_row_order :
  assert property (@(posedge i_clk) disable iff (reset_now)
    accept && !i_beat.header |-> ROWS_USED_W'(i_beat.row) == row_expect_r)
  else $error("block rows out of order");

  a_last_beat :
  assert property (@(posedge i_clk) disable iff (reset_now)
    accept && !i_beat.header |-> i_beat.last == (i_beat.row == ROW_W'(SD_LAST_ROW)))
  else $error("last flag on the wrong beat");

  a_header_between_blocks :
  assert property (@(posedge i_clk) disable iff (reset_now)
    accept && i_beat.header |-> row_expect_r == '0)
  else $error("header inside a block");

  a_sd_mode :
  assert property (@(posedge i_clk) disable iff (reset_now)
    accept && !i_beat.header |-> i_beat.mode == MODE_RESET_SD)
  else $error("encoder got a mode that is not SD");
  // verilog_format: on
`endif

endmodule
