// Candidate metrics of the 16 test patterns and their order, in three stages.
module msn_sd_eng_metric
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  sd_decodes_t                    i_decode,       // stage 8
    input  sd_metrics_t                    i_test_metric,
    input  sd_lrp_list_t                   i_lrp,
    input  sd_line_mag_t                   i_mag,
    output sd_metrics_t                    o_metric,       // stage 11
    output logic         [SD_PATTERNS-1:0] o_ok,
    output sd_order_t                      o_order
);

  localparam int CORRECTIONS = 3;  // two BCH positions and the parity position
  localparam int SUM_W = SD_METRIC_W + 1;
  localparam int METRIC_MAX = (SD_LRP + CORRECTIONS) * SD_SOFT_MAX;

  // STAGE 1: MAGNITUDES OF THE CORRECTIONS
  // A correction that lands on a flipped test position undoes that flip, so its magnitude is
  // subtracted.
  sd_gf_t      [     SD_LRP-1:0]                  lrp_column;
  logic        [     SD_LRP-1:0]                  lrp_parity;
  sd_mag_t     [SD_PATTERNS-1:0][CORRECTIONS-1:0] term_mag_nxt;
  logic        [SD_PATTERNS-1:0][CORRECTIONS-1:0] term_undo_nxt;
  sd_mag_t     [SD_PATTERNS-1:0][CORRECTIONS-1:0] term_mag_r;
  logic        [SD_PATTERNS-1:0][CORRECTIONS-1:0] term_undo_r;
  sd_metrics_t                                    test_metric_r;
  logic        [SD_PATTERNS-1:0]                  ok_s1_r;

  always_comb begin
    for (int k = 0; k < SD_LRP; k++) begin
      lrp_column[k] = SD_COLUMN1[i_lrp[k].pos];
      lrp_parity[k] = i_lrp[k].pos == SD_POS_W'(SD_PARITY_POS);
    end
  end

  for (genvar j = 0; j < SD_PATTERNS; j++) begin : g_term
    always_comb begin
      term_mag_nxt[j]  = '0;
      term_undo_nxt[j] = '0;
      for (int i = 0; i < SD_N - 1; i++) begin
        if (i_decode[j].has_first && i_decode[j].first == SD_COLUMN1[i]) begin
          term_mag_nxt[j][0] |= i_mag[i];
        end
        if (i_decode[j].has_second && i_decode[j].second == SD_COLUMN1[i]) begin
          term_mag_nxt[j][1] |= i_mag[i];
        end
      end
      if (i_decode[j].parity_flip) term_mag_nxt[j][2] = i_mag[SD_PARITY_POS];
      for (int k = 0; k < SD_LRP; k++) begin
        if (j[k] && !lrp_parity[k]) begin
          if (i_decode[j].has_first && i_decode[j].first == lrp_column[k]) begin
            term_undo_nxt[j][0] = 1'b1;
          end
          if (i_decode[j].has_second && i_decode[j].second == lrp_column[k]) begin
            term_undo_nxt[j][1] = 1'b1;
          end
        end
        if (j[k] && lrp_parity[k] && i_decode[j].parity_flip) term_undo_nxt[j][2] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    term_mag_r    <= term_mag_nxt;
    term_undo_r   <= term_undo_nxt;
    test_metric_r <= i_test_metric;
    for (int j = 0; j < SD_PATTERNS; j++) ok_s1_r[j] <= i_decode[j].ok;
  end

  // STAGE 2: METRICS
  logic signed [SD_PATTERNS-1:0][CORRECTIONS-1:0][SUM_W-1:0] term;
  logic signed [SD_PATTERNS-1:0][      SUM_W-1:0]            sum;
  sd_metrics_t                                               metric_s2_r;
  logic        [SD_PATTERNS-1:0]                             ok_s2_r;

  always_comb begin
    for (int j = 0; j < SD_PATTERNS; j++) begin
      for (int c = 0; c < CORRECTIONS; c++) begin
        term[j][c] = term_undo_r[j][c] ? -SUM_W'(term_mag_r[j][c]) : SUM_W'(term_mag_r[j][c]);
      end
      sum[j] = (SUM_W'(test_metric_r[j]) + term[j][0]) + (term[j][1] + term[j][2]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SD_PATTERNS; j++) metric_s2_r[j] <= sum[j][SD_METRIC_W-1:0];
    ok_s2_r <= ok_s1_r;
  end

  // STAGE 3: ORDER
  // Pattern k ranks ahead of pattern j by a smaller metric, or an equal one and a lower index.
  sd_order_t order_nxt;

  always_comb begin
    for (int j = 0; j < SD_PATTERNS; j++) begin
      for (int k = 0; k < SD_PATTERNS; k++) begin
        if (k < j) order_nxt[j][k] = ok_s2_r[k] && metric_s2_r[k] <= metric_s2_r[j];
        else if (k > j) order_nxt[j][k] = ok_s2_r[k] && metric_s2_r[k] < metric_s2_r[j];
        else order_nxt[j][k] = 1'b0;
      end
    end
  end

  sd_metrics_t                   metric_s3_r;
  logic        [SD_PATTERNS-1:0] ok_s3_r;
  sd_order_t                     order_r;

  always_ff @(posedge i_clk) begin
    metric_s3_r <= metric_s2_r;
    ok_s3_r     <= ok_s2_r;
    order_r     <= order_nxt;
  end

  assign o_metric = metric_s3_r;
  assign o_ok     = ok_s3_r;
  assign o_order  = order_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  // verilog_format: off
  for (genvar j = 0; j < SD_PATTERNS; j++) begin : g_range
    a_metric_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && ok_s1_r[j] |-> !sum[j][SUM_W-1] && sum[j] <= SUM_W'(METRIC_MAX))
    else $error("metric of pattern %0d out of range", j);
  end
  // verilog_format: on
`endif

endmodule
