// Extended BCH(63,45) decoder for the header field code, four pipeline stages.
module msn_hdr_decoder
  import msn_pkg::*;
#(
    parameter  int TAG_W  = 1,
    localparam int CODE_W = HDR_W - ALIGN_W,  // header bits 64 to 127
    localparam int ERR_W  = 3
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic        [CODE_W-1:0] i_code,
    input  logic        [ TAG_W-1:0] i_tag,
    output logic                     o_valid,
    output logic                     o_ok,
    output hdr_fields_t              o_fields,
    output logic        [ ERR_W-1:0] o_errors,  // bits corrected, parity bit included
    output logic        [ TAG_W-1:0] o_tag
);

  localparam int GF_ORDER = (1 << HDR_GF_M) - 1;  // 63, also the BCH length
  localparam int BCH_N = GF_ORDER;
  localparam int T_HDR = 3;
  localparam int COUNT_W = $clog2(BCH_N + 1);

  typedef logic [HDR_GF_M-1:0] gf_t;

  // GF(2^6) ARITHMETIC
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < HDR_GF_M; i++) begin
      if (b[i]) product ^= shifted;
      shifted = {shifted[HDR_GF_M-2:0], 1'b0} ^ (shifted[HDR_GF_M-1] ? HDR_GF_POLY[HDR_GF_M-1:0] : '0);
    end
    return product;
  endfunction

  function automatic logic [GF_ORDER-1:0][HDR_GF_M-1:0] alpha_table();
    logic [GF_ORDER-1:0][HDR_GF_M-1:0] table_value;
    gf_t power;
    power = gf_t'(1);
    for (int i = 0; i < GF_ORDER; i++) begin
      table_value[i] = power;
      power = gf_mul(power, gf_t'(2));
    end
    return table_value;
  endfunction

  function automatic logic [GF_ORDER:0][HDR_GF_M-1:0] inverse_table();
    logic [  GF_ORDER:0][HDR_GF_M-1:0] table_value;
    logic [GF_ORDER-1:0][HDR_GF_M-1:0] powers;
    powers = alpha_table();
    table_value = '0;
    for (int i = 0; i < GF_ORDER; i++) begin
      table_value[powers[i]] = powers[(GF_ORDER-i)%GF_ORDER];
    end
    return table_value;
  endfunction

  localparam logic [GF_ORDER-1:0][HDR_GF_M-1:0] ALPHA = alpha_table();
  localparam logic [GF_ORDER:0][HDR_GF_M-1:0] INVERSE = inverse_table();

  // SYNDROMES
  // Code bit s is the coefficient of x^(62-s) and bit 63 is the overall parity.
  gf_t syn1_nxt;
  gf_t syn3_nxt;
  gf_t syn5_nxt;

  always_comb begin
    syn1_nxt = '0;
    syn3_nxt = '0;
    syn5_nxt = '0;
    for (int s = 0; s < BCH_N; s++) begin
      if (i_code[s]) begin
        syn1_nxt ^= ALPHA[(BCH_N-1-s)%GF_ORDER];
        syn3_nxt ^= ALPHA[(3*(BCH_N-1-s))%GF_ORDER];
        syn5_nxt ^= ALPHA[(5*(BCH_N-1-s))%GF_ORDER];
      end
    end
  end

  logic              s1_valid_r;
  logic [ TAG_W-1:0] s1_tag_r;
  logic [CODE_W-1:0] s1_code_r;
  logic              s1_parity_r;
  gf_t               s1_syn1_r;
  gf_t               s1_syn3_r;
  gf_t               s1_syn5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r    <= i_tag;
    s1_code_r   <= i_code;
    s1_parity_r <= ^i_code;
    s1_syn1_r   <= syn1_nxt;
    s1_syn3_r   <= syn3_nxt;
    s1_syn5_r   <= syn5_nxt;
  end

  // PETERSON DETERMINANT
  gf_t  syn1_square;
  gf_t  syn1_cube;
  gf_t  syn1_fifth;
  gf_t  det_nxt;
  gf_t  num_nxt;
  logic degenerate_fail_nxt;

  always_comb begin
    syn1_square = gf_mul(s1_syn1_r, s1_syn1_r);
    syn1_cube = gf_mul(syn1_square, s1_syn1_r);
    syn1_fifth = gf_mul(gf_mul(syn1_square, syn1_square), s1_syn1_r);
    det_nxt = syn1_cube ^ s1_syn3_r;
    num_nxt = gf_mul(syn1_square, s1_syn3_r) ^ s1_syn5_r;

    // With a zero determinant only zero or one error is consistent.
    degenerate_fail_nxt = 1'b0;
    if (det_nxt == '0) begin
      if (s1_syn1_r != '0) degenerate_fail_nxt = s1_syn5_r != syn1_fifth;
      else degenerate_fail_nxt = s1_syn5_r != '0;
    end
  end

  logic              s2_valid_r;
  logic [ TAG_W-1:0] s2_tag_r;
  logic [CODE_W-1:0] s2_code_r;
  logic              s2_parity_r;
  gf_t               s2_syn1_r;
  gf_t               s2_det_r;
  gf_t               s2_det_inv_r;
  gf_t               s2_num_r;
  logic              s2_degenerate_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r             <= s1_tag_r;
    s2_code_r            <= s1_code_r;
    s2_parity_r          <= s1_parity_r;
    s2_syn1_r            <= s1_syn1_r;
    s2_det_r             <= det_nxt;
    s2_det_inv_r         <= INVERSE[det_nxt];
    s2_num_r             <= num_nxt;
    s2_degenerate_fail_r <= degenerate_fail_nxt;
  end

  // LOCATOR
  gf_t sigma2_nxt;
  gf_t sigma3_nxt;

  always_comb begin
    sigma2_nxt = '0;
    sigma3_nxt = '0;
    if (s2_det_r != '0) begin
      sigma2_nxt = gf_mul(s2_num_r, s2_det_inv_r);
      sigma3_nxt = s2_det_r ^ gf_mul(s2_syn1_r, sigma2_nxt);
    end
  end

  logic              s3_valid_r;
  logic [ TAG_W-1:0] s3_tag_r;
  logic [CODE_W-1:0] s3_code_r;
  logic              s3_parity_r;
  logic              s3_degenerate_fail_r;
  gf_t               s3_sigma1_r;
  gf_t               s3_sigma2_r;
  gf_t               s3_sigma3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r             <= s2_tag_r;
    s3_code_r            <= s2_code_r;
    s3_parity_r          <= s2_parity_r;
    s3_degenerate_fail_r <= s2_degenerate_fail_r;
    s3_sigma1_r          <= s2_syn1_r;
    s3_sigma2_r          <= sigma2_nxt;
    s3_sigma3_r          <= sigma3_nxt;
  end

  // ROOTS AND CORRECTION
  // Exponent e is in error when sigma(alpha^-e) = 0.
  logic        [  BCH_N-1:0] error_at_exponent;
  logic        [COUNT_W-1:0] root_count;
  logic        [  ERR_W-1:0] degree;
  logic                      parity_error;
  logic        [  ERR_W-1:0] error_total;
  logic                      ok_nxt;
  hdr_fields_t               fields_nxt;

  always_comb begin
    for (int e = 0; e < BCH_N; e++) begin
      error_at_exponent[e] = (gf_t'(1) ^ gf_mul(s3_sigma1_r, ALPHA[(GF_ORDER-e)%GF_ORDER]) ^
                              gf_mul(s3_sigma2_r, ALPHA[(2*(GF_ORDER-e))%GF_ORDER]) ^
                              gf_mul(s3_sigma3_r, ALPHA[(3*(GF_ORDER-e))%GF_ORDER])) == '0;
    end
    root_count = COUNT_W'($countones(error_at_exponent));

    if (s3_sigma3_r != '0) degree = ERR_W'(3);
    else if (s3_sigma2_r != '0) degree = ERR_W'(2);
    else if (s3_sigma1_r != '0) degree = ERR_W'(1);
    else degree = '0;

    parity_error = s3_parity_r ^ degree[0];
    error_total = degree + ERR_W'(parity_error);
    ok_nxt = !s3_degenerate_fail_r && (root_count == COUNT_W'(degree)) && (error_total <= ERR_W'(T_HDR));

    for (int k = 0; k < HDR_FIELD_W; k++) begin
      fields_nxt[k] = s3_code_r[k] ^ error_at_exponent[BCH_N-1-k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    o_tag    <= s3_tag_r;
    o_ok     <= ok_nxt;
    o_fields <= fields_nxt;
    o_errors <= error_total;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pass_within_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_ok |-> o_errors <= ERR_W'(T_HDR));
`endif

endmodule
