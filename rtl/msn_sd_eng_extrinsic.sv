// Decision, competitor per position and extrinsic values of a line, in three stages.
module msn_sd_eng_extrinsic
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  sd_metrics_t                     i_metric,   // stage 11
    input  logic          [SD_PATTERNS-1:0] i_ok,
    input  sd_order_t                       i_order,
    input  sd_decodes_t                     i_decode,
    input  sd_lrp_list_t                    i_lrp,
    input  sd_line_soft_t                   i_soft,     // stage 13
    input  sd_beta_t                        i_beta,
    output sd_line_soft_t                   o_ext,      // stage 14
    output logic          [       SD_N-1:0] o_decision
);

  localparam int DIFF_W = SD_METRIC_W + 2;
  localparam logic signed [DIFF_W-1:0] VALUE_HIGH = DIFF_W'(SD_SOFT_MAX);
  localparam logic signed [DIFF_W-1:0] VALUE_LOW = -VALUE_HIGH;

  // STAGE 1: DECISION AND COMPETITOR MASKS
  // Flips are rebuilt from the locators rather than carried from the metric stages, because
  // 16 locator pairs are far fewer flops than 16 flip vectors.
  logic              [SD_PATTERNS-1:0] best;
  sd_metric_t                          best_metric;
  sd_pattern_lines_t                   flips;
  logic              [       SD_N-1:0] best_flips;
  sd_pattern_lines_t                   mask_nxt;

  sd_pattern_lines_t                   mask_r;  // candidates that differ from the decision
  logic              [       SD_N-1:0] best_flips_r;
  sd_metric_t                          best_metric_r;
  logic                                found_r;
  sd_metrics_t                         metric_r;
  sd_order_t                           order_r;

  for (genvar j = 0; j < SD_PATTERNS; j++) begin : g_flips
    always_comb begin
      for (int i = 0; i < SD_N; i++) begin
        flips[j][i] = 1'b0;
        for (int k = 0; k < SD_LRP; k++) begin
          if (j[k] && i_lrp[k].pos == SD_POS_W'(i)) flips[j][i] = 1'b1;
        end
        if (i < SD_PARITY_POS) begin
          if (i_decode[j].has_first && i_decode[j].first == SD_COLUMN1[i]) flips[j][i] ^= 1'b1;
          if (i_decode[j].has_second && i_decode[j].second == SD_COLUMN1[i]) flips[j][i] ^= 1'b1;
        end else if (i_decode[j].parity_flip) begin
          flips[j][i] ^= 1'b1;
        end
      end
    end
  end

  always_comb begin
    best_metric = '0;
    best_flips  = '0;
    for (int j = 0; j < SD_PATTERNS; j++) begin
      best[j] = i_ok[j] && i_order[j] == '0;
      if (best[j]) begin
        best_metric |= i_metric[j];
        best_flips |= flips[j];
      end
    end
    for (int j = 0; j < SD_PATTERNS; j++) begin
      mask_nxt[j] = i_ok[j] ? flips[j] ^ best_flips : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    mask_r        <= mask_nxt;
    best_flips_r  <= best_flips;
    best_metric_r <= best_metric;
    found_r       <= |i_ok;
    metric_r      <= i_metric;
    order_r       <= i_order;
  end

  // STAGE 2: COMPETITORS
  // The competitor of a position is the first pattern of its mask in metric order. Its metric
  // is kept as bit planes, bit b of every position in one vector.
  logic              [       SD_N-1:0]           ahead;
  sd_pattern_lines_t                             competitor;
  logic              [       SD_N-1:0]           has_competitor_nxt;
  logic              [SD_METRIC_W-1:0][SD_N-1:0] competitor_planes_nxt;

  logic              [       SD_N-1:0]           has_competitor_r;
  logic              [SD_METRIC_W-1:0][SD_N-1:0] competitor_planes_r;
  logic              [       SD_N-1:0]           best_flips_s2_r;
  sd_metric_t                                    best_metric_s2_r;
  logic                                          found_s2_r;

  always_comb begin
    has_competitor_nxt = '0;
    for (int j = 0; j < SD_PATTERNS; j++) begin
      ahead = '0;
      for (int k = 0; k < SD_PATTERNS; k++) begin
        if (order_r[j][k]) ahead |= mask_r[k];
      end
      competitor[j] = mask_r[j] & ~ahead;
      has_competitor_nxt |= mask_r[j];
    end
    for (int b = 0; b < SD_METRIC_W; b++) begin
      competitor_planes_nxt[b] = '0;
      for (int j = 0; j < SD_PATTERNS; j++) begin
        if (metric_r[j][b]) competitor_planes_nxt[b] |= competitor[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    has_competitor_r    <= has_competitor_nxt;
    competitor_planes_r <= competitor_planes_nxt;
    best_flips_s2_r     <= best_flips_r;
    best_metric_s2_r    <= best_metric_r;
    found_s2_r          <= found_r;
  end

  // STAGE 3: EXTRINSIC VALUES
  sd_metric_t    [SD_N-1:0]             competitor_metric;
  logic          [SD_N-1:0]             decision;
  logic signed   [SD_N-1:0][DIFF_W-1:0] difference;
  logic signed   [SD_N-1:0][DIFF_W-1:0] value;
  sd_line_soft_t                        ext_nxt;

  always_comb begin
    for (int i = 0; i < SD_N; i++) begin
      for (int b = 0; b < SD_METRIC_W; b++) competitor_metric[i][b] = competitor_planes_r[b][i];
      decision[i]   = i_soft[i][SD_SOFT_W-1] ^ best_flips_s2_r[i];
      difference[i] = DIFF_W'(competitor_metric[i]) - DIFF_W'(best_metric_s2_r);
      value[i]      = (decision[i] ? -difference[i] : difference[i]) - DIFF_W'(i_soft[i]);
      if (!found_s2_r) ext_nxt[i] = '0;
      else if (!has_competitor_r[i]) begin
        ext_nxt[i] = decision[i] ? -SD_SOFT_W'(i_beta) : SD_SOFT_W'(i_beta);
      end else if ($signed(value[i]) > VALUE_HIGH) ext_nxt[i] = SD_SOFT_W'(SD_SOFT_MAX);
      else if ($signed(value[i]) < VALUE_LOW) ext_nxt[i] = -SD_SOFT_W'(SD_SOFT_MAX);
      else ext_nxt[i] = SD_SOFT_W'(value[i]);
    end
  end

  sd_line_soft_t            ext_r;
  logic          [SD_N-1:0] decision_r;

  always_ff @(posedge i_clk) begin
    ext_r      <= ext_nxt;
    decision_r <= decision;
  end

  assign o_ext      = ext_r;
  assign o_decision = decision_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  logic [SD_N-1:0] competitor_any;
  logic [SD_N-1:0] competitor_twice;

  always_comb begin
    competitor_any   = '0;
    competitor_twice = '0;
    for (int j = 0; j < SD_PATTERNS; j++) begin
      competitor_twice |= competitor_any & competitor[j];
      competitor_any |= competitor[j];
    end
  end

  // verilog_format: off
  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> $onehot0(best) && (|best == |i_ok))
  else $error("decision is not a single pattern");

  a_competitor_needs_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] && !found_s2_r |-> has_competitor_r == '0)
  else $error("competitor without a decoded pattern");

  a_one_competitor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] |-> competitor_twice == '0 && competitor_any == has_competitor_nxt)
  else $error("a position has no competitor or two");

  for (genvar i = 0; i < SD_N; i++) begin : g_position
    a_competitor_metric :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && has_competitor_r[i] |-> competitor_metric[i] >= best_metric_s2_r)
    else $error("competitor of position %0d beats the decision", i);
  end
  // verilog_format: on
`endif

endmodule
