// Syndromes of the hard decisions and of the 16 test patterns, with their test-position metrics.
module msn_sd_eng_syndrome
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic         [       SD_N-1:0] i_hard,        // stage 1, 1 where R < 0
    input  sd_lrp_list_t                   i_lrp,         // stage 5
    output sd_gf_t       [SD_PATTERNS-1:0] o_synd1,       // stage 6
    output sd_gf_t       [SD_PATTERNS-1:0] o_synd3,
    output logic         [SD_PATTERNS-1:0] o_parity,
    output sd_metrics_t                    o_test_metric  // sum of |R| over the test positions
);

  localparam int DELAY = 4;  // stages 2 to 5, while the selection runs

  // BASE SYNDROMES
  sd_gf_t base_synd1;
  sd_gf_t base_synd3;

  always_comb begin
    base_synd1 = '0;
    base_synd3 = '0;
    for (int i = 0; i < SD_N - 1; i++) begin
      if (i_hard[i]) begin
        base_synd1 ^= SD_COLUMN1[i];
        base_synd3 ^= SD_COLUMN3[i];
      end
    end
  end

  // ALIGN WITH THE SELECTION
  sd_gf_t [DELAY-1:0] synd1_r;
  sd_gf_t [DELAY-1:0] synd3_r;
  logic   [DELAY-1:0] parity_r;

  always_ff @(posedge i_clk) begin
    synd1_r  <= {synd1_r[DELAY-2:0], base_synd1};
    synd3_r  <= {synd3_r[DELAY-2:0], base_synd3};
    parity_r <= {parity_r[DELAY-2:0], ^i_hard};
  end

  // TEST PATTERNS
  sd_gf_t      [     SD_LRP-1:0] lrp_column1;
  sd_gf_t      [     SD_LRP-1:0] lrp_column3;
  sd_gf_t      [SD_PATTERNS-1:0] synd1_nxt;
  sd_gf_t      [SD_PATTERNS-1:0] synd3_nxt;
  logic        [SD_PATTERNS-1:0] parity_nxt;
  sd_metrics_t                   metric_nxt;

  always_comb begin
    for (int k = 0; k < SD_LRP; k++) begin
      lrp_column1[k] = SD_COLUMN1[i_lrp[k].pos];
      lrp_column3[k] = SD_COLUMN3[i_lrp[k].pos];
    end
    for (int j = 0; j < SD_PATTERNS; j++) begin
      synd1_nxt[j]  = synd1_r[DELAY-1];
      synd3_nxt[j]  = synd3_r[DELAY-1];
      parity_nxt[j] = parity_r[DELAY-1];
      metric_nxt[j] = '0;
      for (int k = 0; k < SD_LRP; k++) begin
        if (j[k]) begin
          synd1_nxt[j] ^= lrp_column1[k];
          synd3_nxt[j] ^= lrp_column3[k];
          parity_nxt[j] ^= 1'b1;
          metric_nxt[j] += SD_METRIC_W'(i_lrp[k].mag);
        end
      end
    end
  end

  sd_gf_t      [SD_PATTERNS-1:0] test_synd1_r;
  sd_gf_t      [SD_PATTERNS-1:0] test_synd3_r;
  logic        [SD_PATTERNS-1:0] test_parity_r;
  sd_metrics_t                   test_metric_r;

  always_ff @(posedge i_clk) begin
    test_synd1_r  <= synd1_nxt;
    test_synd3_r  <= synd3_nxt;
    test_parity_r <= parity_nxt;
    test_metric_r <= metric_nxt;
  end

  assign o_synd1       = test_synd1_r;
  assign o_synd3       = test_synd3_r;
  assign o_parity      = test_parity_r;
  assign o_test_metric = test_metric_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DELAY:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[DELAY-1:0], i_valid};
  end

  // verilog_format: off
  a_pattern_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[DELAY] |-> test_metric_r[0] == '0)
  else $error("pattern 0 flips a test position");

  a_metric_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[DELAY] |-> test_metric_r[SD_PATTERNS-1] <= SD_METRIC_W'(SD_LRP * SD_SOFT_MAX))
  else $error("test metric out of range");
  // verilog_format: on
`endif

endmodule
