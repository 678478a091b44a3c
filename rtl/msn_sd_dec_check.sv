// Row and column syndromes of the decided block, for its uncorrectable flag.
module msn_sd_dec_check
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_valid,    // one row band, bands 0 to 15 in order
    input sd_band_t      i_band,
    input sd_band_bits_t i_decision,

    output logic o_done,  // two cycles after band 15
    output logic o_bad
);

  // Column syndromes run Horner's rule over the bands: the sum over rows r of D(r) alpha^(255 - r),
  // which is alpha S1, and the same with alpha^3 for S3. Row 255 is the parity row and adds nothing.
  localparam sd_gf_map_t STEP1_MAP = sd_scale_map(sd_gf_power(SD_ENGINES));
  localparam sd_gf_map_t STEP3_MAP = sd_scale_map(sd_gf_power(3 * SD_ENGINES));

  typedef sd_gf_t [SD_ENGINES-1:0] weights_t;

  // Weight of row e of a band, alpha^(power (15 - e))
  function automatic weights_t row_weights(int power);
    weights_t weights;
    sd_gf_t   step;
    step = sd_gf_power(power);
    weights[SD_ENGINES-1] = SD_GF_M'(1);
    for (int e = SD_ENGINES - 2; e >= 0; e--) weights[e] = sd_gf_mul(weights[e+1], step);
    return weights;
  endfunction

  localparam weights_t WEIGHTS1 = row_weights(1);
  localparam weights_t WEIGHTS3 = row_weights(3);

  // ROW SYNDROMES
  logic [SD_ENGINES-1:0][SD_GF_M-1:0] row_s1;
  logic [SD_ENGINES-1:0][SD_GF_M-1:0] row_s3;
  logic [SD_ENGINES-1:0]              row_parity;

  for (genvar e = 0; e < SD_ENGINES; e++) begin : g_row
    always_comb begin
      row_s1[e] = '0;
      row_s3[e] = '0;
      for (int p = 0; p < SD_PARITY_POS; p++) begin
        if (i_decision[e][p]) begin
          row_s1[e] ^= SD_COLUMN1[p];
          row_s3[e] ^= SD_COLUMN3[p];
        end
      end
    end

    assign row_parity[e] = ^i_decision[e];
  end

  // COLUMN TERMS OF THE BAND
  logic   [SD_ENGINES-1:0] row_used;
  sd_gf_t [      SD_N-1:0] band_s1;
  sd_gf_t [      SD_N-1:0] band_s3;
  logic   [      SD_N-1:0] band_parity;

  always_comb begin
    row_used = '1;
    if (i_band == sd_band_t'(SD_TILES - 1)) row_used[SD_ENGINES-1] = 1'b0;
  end

  for (genvar c = 0; c < SD_N; c++) begin : g_column
    always_comb begin
      band_s1[c]     = '0;
      band_s3[c]     = '0;
      band_parity[c] = 1'b0;
      for (int e = 0; e < SD_ENGINES; e++) begin
        if (i_decision[e][c] && row_used[e]) begin
          band_s1[c] ^= WEIGHTS1[e];
          band_s3[c] ^= WEIGHTS3[e];
        end
        band_parity[c] ^= i_decision[e][c];
      end
    end
  end

  // STAGE 1
  logic                    valid_r;
  logic                    first_r;
  logic                    last_r;
  logic   [SD_ENGINES-1:0] row_bad_r;
  sd_gf_t [      SD_N-1:0] column_s1_r;
  sd_gf_t [      SD_N-1:0] column_s3_r;
  logic   [      SD_N-1:0] column_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      first_r <= i_band == '0;
      last_r  <= i_band == sd_band_t'(SD_TILES - 1);
      for (int e = 0; e < SD_ENGINES; e++) begin
        row_bad_r[e] <= row_s1[e] != '0 || row_s3[e] != '0 || row_parity[e];
      end
    end
  end

  for (genvar c = 0; c < SD_N; c++) begin : g_column_state
    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        if (i_band == '0) begin
          column_s1_r[c]     <= band_s1[c];
          column_s3_r[c]     <= band_s3[c];
          column_parity_r[c] <= band_parity[c];
        end else begin
          column_s1_r[c]     <= sd_gf_map(STEP1_MAP, column_s1_r[c]) ^ band_s1[c];
          column_s3_r[c]     <= sd_gf_map(STEP3_MAP, column_s3_r[c]) ^ band_s3[c];
          column_parity_r[c] <= column_parity_r[c] ^ band_parity[c];
        end
      end
    end
  end

  // STAGE 2
  logic rows_bad_r;
  logic rows_bad;
  logic columns_bad;

  assign rows_bad = (first_r ? 1'b0 : rows_bad_r) || (row_bad_r != '0);
  assign columns_bad = column_s1_r != '0 || column_s3_r != '0 || column_parity_r != '0;

  always_ff @(posedge i_clk) begin
    if (valid_r) rows_bad_r <= rows_bad;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= valid_r && last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r && last_r) o_bad <= rows_bad || columns_bad;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  sd_band_t next_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_band_r <= '0;
    else if (i_valid) next_band_r <= i_band + 1'b1;
  end

  a_band_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_band == next_band_r)
  else $error("band %0d out of order", i_band);
`endif

endmodule
