// Chase-Pyndiah engine of the SD decoder, one row or column per cycle at a fixed latency.
module msn_sd_engine
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  sd_half_t                    i_half,     // half-iteration 0 to 5
    input  sd_line_samples_t            i_samples,
    input  sd_line_soft_t               i_ext,      // W of the previous half-iteration
    output logic                        o_valid,    // SD_ENG_LATENCY cycles after i_valid
    output sd_line_soft_t               o_ext,
    output logic             [SD_N-1:0] o_decision
);

  // Stage s of the pipeline ends in the registers tagged with s, and the output is stage 14.
  localparam int LAST = SD_ENG_LATENCY;
  localparam int SELECT_STAGE = 5;
  localparam int SYNDROME_STAGE = 6;
  localparam int ALGEBRA_STAGE = 8;
  localparam int ORDER_STAGE = 11;
  localparam int SUM_W = SD_SOFT_W + 1;
  localparam int PRODUCT_W = SD_WEIGHT_W + SD_SOFT_W;
  localparam logic signed [SUM_W-1:0] SUM_HIGH = SUM_W'(SD_SOFT_MAX);
  localparam logic signed [SUM_W-1:0] SUM_LOW = -SUM_HIGH;

  // VALID
  logic [LAST:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LAST-1:1], i_valid};
  end

  assign o_valid = valid_r[LAST];

  // STAGE 1: SOFT INPUT
  logic          [SD_WEIGHT_W-1:0]                   weight;
  logic          [       SD_N-1:0][   SD_SOFT_W-1:0] ext_mag;
  logic          [       SD_N-1:0][   PRODUCT_W-1:0] product;
  logic          [       SD_N-1:0][   SD_SOFT_W-1:0] scaled_mag;
  logic          [       SD_N-1:0][SD_CHANNEL_W-1:0] channel;
  logic signed   [       SD_N-1:0][       SUM_W-1:0] sum;
  sd_line_soft_t                                     soft_nxt;

  assign weight = sd_weight(i_half);

  always_comb begin
    for (int i = 0; i < SD_N; i++) begin
      ext_mag[i] = i_ext[i][SD_SOFT_W-1] ? -i_ext[i] : i_ext[i];
      product[i] = PRODUCT_W'(weight) * PRODUCT_W'(ext_mag[i]) + PRODUCT_W'(1 << (SD_WEIGHT_SHIFT - 1));
      scaled_mag[i] = SD_SOFT_W'(product[i] >> SD_WEIGHT_SHIFT);
      sum[i] = i_ext[i][SD_SOFT_W-1] ? -SUM_W'(scaled_mag[i]) : SUM_W'(scaled_mag[i]);
      channel[i] = {1'b0, i_samples[i][SD_SAMPLE_W-2:0], 1'b1};
      if (i_samples[i][SD_SAMPLE_W-1]) channel[i] = -channel[i];
      sum[i] += SUM_W'($signed(channel[i]));
      if ($signed(sum[i]) > SUM_HIGH) soft_nxt[i] = SD_SOFT_W'(SD_SOFT_MAX);
      else if ($signed(sum[i]) < SUM_LOW) soft_nxt[i] = -SD_SOFT_W'(SD_SOFT_MAX);
      else soft_nxt[i] = SD_SOFT_W'(sum[i]);
    end
  end

  // SOFT AND BETA DELAY
  sd_line_soft_t [LAST-1:1] soft_r;
  sd_beta_t      [LAST-1:1] beta_r;

  always_ff @(posedge i_clk) begin
    soft_r[1] <= soft_nxt;
    beta_r[1] <= sd_beta(i_half);
    for (int s = 2; s < LAST; s++) begin
      soft_r[s] <= soft_r[s-1];
      beta_r[s] <= beta_r[s-1];
    end
  end

  function automatic sd_line_mag_t line_mag(sd_line_soft_t values);
    sd_line_mag_t mag;
    for (int i = 0; i < SD_N; i++) begin
      mag[i] = SD_MAG_W'(values[i][SD_SOFT_W-1] ? -values[i] : values[i]);
    end
    return mag;
  endfunction

  function automatic logic [SD_N-1:0] line_hard(sd_line_soft_t values);
    logic [SD_N-1:0] hard;
    for (int i = 0; i < SD_N; i++) hard[i] = values[i][SD_SOFT_W-1];
    return hard;
  endfunction

  // STAGES 2 TO 5: LEAST RELIABLE POSITIONS
  sd_lrp_list_t lrp;

  msn_sd_eng_select u_select (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[1]),
      .i_mag  (line_mag(soft_r[1])),
      .o_lrp  (lrp)
  );

  // STAGES 2 TO 6: SYNDROMES
  sd_gf_t      [SD_PATTERNS-1:0] synd1;
  sd_gf_t      [SD_PATTERNS-1:0] synd3;
  logic        [SD_PATTERNS-1:0] parity;
  sd_metrics_t                   test_metric;

  msn_sd_eng_syndrome u_syndrome (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[1]),
      .i_hard       (line_hard(soft_r[1])),
      .i_lrp        (lrp),
      .o_synd1      (synd1),
      .o_synd3      (synd3),
      .o_parity     (parity),
      .o_test_metric(test_metric)
  );

  // STAGES 7 AND 8: ALGEBRAIC DECODES
  sd_decodes_t decode;

  for (genvar j = 0; j < SD_PATTERNS; j++) begin : g_pattern
    msn_sd_eng_algebra u_algebra (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (valid_r[SYNDROME_STAGE]),
        .i_synd1 (synd1[j]),
        .i_synd3 (synd3[j]),
        .i_parity(parity[j]),
        .o_decode(decode[j])
    );
  end

  // SIDE DELAYS
  sd_lrp_list_t [ORDER_STAGE:SELECT_STAGE+1] lrp_r;
  sd_metrics_t [ALGEBRA_STAGE:SYNDROME_STAGE+1] test_metric_r;
  sd_decodes_t [ORDER_STAGE:ALGEBRA_STAGE+1] decode_r;

  always_ff @(posedge i_clk) begin
    lrp_r[SELECT_STAGE+1] <= lrp;
    for (int s = SELECT_STAGE + 2; s <= ORDER_STAGE; s++) lrp_r[s] <= lrp_r[s-1];
    test_metric_r[SYNDROME_STAGE+1] <= test_metric;
    for (int s = SYNDROME_STAGE + 2; s <= ALGEBRA_STAGE; s++)
    test_metric_r[s] <= test_metric_r[s-1];
    decode_r[ALGEBRA_STAGE+1] <= decode;
    for (int s = ALGEBRA_STAGE + 2; s <= ORDER_STAGE; s++) decode_r[s] <= decode_r[s-1];
  end

  // STAGES 9 TO 11: METRICS AND ORDER
  sd_metrics_t                   metric;
  logic        [SD_PATTERNS-1:0] ok;
  sd_order_t                     order;

  msn_sd_eng_metric u_metric (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[ALGEBRA_STAGE]),
      .i_decode     (decode),
      .i_test_metric(test_metric_r[ALGEBRA_STAGE]),
      .i_lrp        (lrp_r[ALGEBRA_STAGE]),
      .i_mag        (line_mag(soft_r[ALGEBRA_STAGE])),
      .o_metric     (metric),
      .o_ok         (ok),
      .o_order      (order)
  );

  // STAGES 12 TO 14: DECISION AND EXTRINSIC VALUES
  msn_sd_eng_extrinsic u_extrinsic (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (valid_r[ORDER_STAGE]),
      .i_metric  (metric),
      .i_ok      (ok),
      .i_order   (order),
      .i_decode  (decode_r[ORDER_STAGE]),
      .i_lrp     (lrp_r[ORDER_STAGE]),
      .i_soft    (soft_r[LAST-1]),
      .i_beta    (beta_r[LAST-1]),
      .o_ext     (o_ext),
      .o_decision(o_decision)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_half_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_half < SD_HALF_W'(SD_HALF_ITERATIONS))
  else $error("half-iteration %0d out of range", i_half);

  for (genvar i = 0; i < SD_N; i++) begin : g_position
    a_ext_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_ext[i] != SD_SOFT_W'(1 << (SD_SOFT_W - 1)))
    else $error("extrinsic input of position %0d out of range", i);

    a_ext_out_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_ext[i] != SD_SOFT_W'(1 << (SD_SOFT_W - 1)))
    else $error("extrinsic output of position %0d out of range", i);
  end
  // verilog_format: on
`endif

endmodule
