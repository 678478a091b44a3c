// Error locator of the HD engine from S1, S3, S5 and S7 by Peterson determinants.
module msn_hd_engine_locator
  import msn_pkg::*;
  import msn_gf_pkg::*;
  import msn_hd_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [BCH_PAR_MAX-1:0] i_synd,  // S1, S3, S5, S7
    input t_sel_e i_t_sel,
    output logic o_valid,
    output degree_t o_degree,
    output logic o_consistent,  // syndromes beyond the solved system agree
    output gf_t o_synd1,
    output gf_t o_divisor2,  // operand of the inverse for each degree
    output gf_t o_divisor3,
    output gf_t o_divisor4,
    output gf_t o_scale,  // S1 for degree 4 with S1 != 0, else 1
    output gf_t o_linear_coef,  // cubic coefficient before scaling
    output gf_t o_sigma2,
    output gf_t o_sigma3,
    output gf_t o_const_coef,  // S1 sigma2 + sigma3
    output gf_t o_resolvent_det,  // resolvent constant times det
    output gf_t o_affine_const,  // constant of the affine quartic over divisor^2
    output gf_t o_sigma3_resolvent  // sigma3 times resolvent constant
);

  // The locator is kept projective: sigma_i = sigma_r[i] / det_r, sigma1 = S1.

  // STAGE 1: DETERMINANTS
  gf_t  synd1;
  gf_t  synd3;
  gf_t  synd5;
  gf_t  synd7;
  gf_t  synd1_sq;
  gf_t  synd1_cube;
  gf_t  synd1_pow4;
  gf_t  synd1_pow5;
  gf_t  synd3_sq;
  gf_t  delta3;  // S3 + S1^3
  gf_t  reduced5;  // S5 + S1^5
  gf_t  reduced7;  // S7 + S1 S3^2
  gf_t  delta4;
  gf_t  sigma2_t4;
  gf_t  sigma3_t4;
  gf_t  sigma4_t4;
  gf_t  sigma2_t3;
  gf_t  sigma3_t3;
  gf_t  residual7;
  logic delta3_zero;
  logic delta4_zero;

  gf_t  det_nxt;
  gf_t  sigma2_nxt;
  gf_t  sigma3_nxt;
  gf_t  sigma4_nxt;
  logic consistent_nxt;

  assign synd1 = i_synd[0*GF_M+:GF_M];
  assign synd3 = i_synd[1*GF_M+:GF_M];
  assign synd5 = i_synd[2*GF_M+:GF_M];
  assign synd7 = i_synd[3*GF_M+:GF_M];

  assign synd1_sq = gf_sq(synd1);
  assign synd1_cube = gf_mul(synd1_sq, synd1);
  assign synd1_pow4 = gf_sq(synd1_sq);
  assign synd1_pow5 = gf_mul(synd1_pow4, synd1);
  assign synd3_sq = gf_sq(synd3);

  assign delta3 = synd3 ^ synd1_cube;
  assign reduced5 = synd5 ^ synd1_pow5;
  assign reduced7 = synd7 ^ gf_mul(synd1, synd3_sq);

  // t = 4 by Cramer's rule after sigma1 = S1
  always_comb begin
    delta4 = gf_mul(synd1, reduced5) ^ gf_mul(synd3, delta3);

    sigma2_t4 = gf_sq(gf_mul(synd1, delta3));
    sigma2_t4 ^= gf_mul(synd3, reduced5);
    sigma2_t4 ^= gf_mul(synd1, reduced7);

    sigma3_t4 = gf_mul(gf_mul(synd1, synd3), reduced5);
    sigma3_t4 ^= gf_mul(synd1_sq, reduced7);
    sigma3_t4 ^= gf_mul(delta3, synd3_sq);
    sigma3_t4 ^= gf_mul(gf_mul(synd1, synd5), delta3);

    sigma4_t4 = gf_mul(delta3, reduced7);
    sigma4_t4 ^= gf_sq(reduced5);
    sigma4_t4 ^= gf_mul(delta3, gf_mul(synd1_pow4, synd3));
    sigma4_t4 ^= gf_mul(delta3, gf_mul(synd1_sq, synd5));
  end

  // t = 3, det = delta3
  assign sigma2_t3 = gf_mul(synd1_sq, synd3) ^ synd5;
  assign sigma3_t3 = gf_sq(delta3) ^ gf_mul(synd1, sigma2_t3);

  // S7 check of the degree-2 solution, scaled by S1
  always_comb begin
    residual7 = gf_mul(synd1, synd7);
    residual7 ^= gf_mul(synd1_sq, synd3_sq);
    residual7 ^= gf_mul(synd5, delta3);
  end

  assign delta3_zero = delta3 == '0;
  assign delta4_zero = delta4 == '0;

  // Below the top determinant the degree is at most 2: sigma2 = delta3 / S1.
  // With t = 2, S1 = 0 and S3 != 0 the decode fails later on a zero divisor.
  always_comb begin
    det_nxt = synd1;
    sigma2_nxt = delta3;
    sigma3_nxt = '0;
    sigma4_nxt = '0;
    consistent_nxt = 1'b1;
    unique case (i_t_sel)
      T_2: ;
      T_3: begin
        if (!delta3_zero) begin
          det_nxt = delta3;
          sigma2_nxt = sigma2_t3;
          sigma3_nxt = sigma3_t3;
        end else begin
          consistent_nxt = reduced5 == '0;
        end
      end
      default: begin
        if (!delta4_zero) begin
          det_nxt = delta4;
          sigma2_nxt = sigma2_t4;
          sigma3_nxt = sigma3_t4;
          sigma4_nxt = sigma4_t4;
        end else if (synd1 != '0) begin
          consistent_nxt = residual7 == '0;
        end else begin
          consistent_nxt = synd5 == '0 && synd7 == '0;
        end
      end
    endcase
  end

  logic valid1_r;
  gf_t  synd1_r;
  gf_t  det_r;
  gf_t  sigma2_r;
  gf_t  sigma3_r;
  gf_t  sigma4_r;
  logic consistent1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    synd1_r <= synd1;
    det_r <= det_nxt;
    sigma2_r <= sigma2_nxt;
    sigma3_r <= sigma3_nxt;
    sigma4_r <= sigma4_nxt;
    consistent1_r <= consistent_nxt;
  end

  // STAGE 2: DEGREE AND CUBIC COEFFICIENTS
  degree_t degree_nxt;
  gf_t     synd1_sq2;
  logic    synd1_zero;
  gf_t     scale_nxt;
  gf_t     const_coef_nxt;
  gf_t     depressed_coef;  // S1^2 det + sigma2
  gf_t     resolvent;  // sigma3^2 + S1 sigma2 sigma3 + S1^2 sigma4, times det^2
  gf_t     shifted_coef;  // sqrt(S1 sigma3) + sigma2, times det
  gf_t     linear_coef_nxt;

  assign synd1_sq2  = gf_sq(synd1_r);
  assign synd1_zero = synd1_r == '0;

  always_comb begin
    if (sigma4_r != '0) degree_nxt = DEGREE_W'(4);
    else if (sigma3_r != '0) degree_nxt = DEGREE_W'(3);
    else if (sigma2_r != '0) degree_nxt = DEGREE_W'(2);
    else if (!synd1_zero && det_r != '0) degree_nxt = DEGREE_W'(1);
    else degree_nxt = DEGREE_W'(0);
  end

  assign scale_nxt = (sigma4_r != '0 && !synd1_zero) ? synd1_r : GF_M'(1);
  assign const_coef_nxt = gf_mul(synd1_r, sigma2_r) ^ sigma3_r;
  assign depressed_coef = gf_mul(synd1_sq2, det_r) ^ sigma2_r;
  assign resolvent = gf_mul(sigma3_r, const_coef_nxt) ^ gf_mul(gf_mul(synd1_sq2, sigma4_r), det_r);
  assign shifted_coef = gf_sqrt(gf_mul(gf_mul(synd1_r, sigma3_r), det_r)) ^ sigma2_r;
  assign linear_coef_nxt = sigma4_r != '0 ? shifted_coef : depressed_coef;

  gf_t divisor2_nxt;
  gf_t divisor3_nxt;
  gf_t divisor4_nxt;
  gf_t resolvent_det_nxt;
  gf_t affine_const_nxt;
  gf_t sigma3_resolvent_nxt;

  assign divisor2_nxt = gf_mul(det_r, synd1_sq2);
  assign divisor3_nxt = gf_mul(gf_sq(const_coef_nxt), det_r);
  assign divisor4_nxt = gf_mul(resolvent, gf_mul(det_r, scale_nxt));
  assign resolvent_det_nxt = gf_mul(resolvent, det_r);
  assign affine_const_nxt = synd1_zero ? gf_mul(sigma4_r, det_r) : resolvent;
  assign sigma3_resolvent_nxt = gf_mul(sigma3_r, resolvent);

  logic    valid2_r;
  degree_t degree_r;
  logic    consistent2_r;
  gf_t     synd1_2_r;
  gf_t     divisor2_r;
  gf_t     divisor3_r;
  gf_t     divisor4_r;
  gf_t     scale_r;
  gf_t     linear_coef_r;
  gf_t     sigma2_2_r;
  gf_t     sigma3_2_r;
  gf_t     const_coef_r;
  gf_t     resolvent_det_r;
  gf_t     affine_const_r;
  gf_t     sigma3_resolvent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    degree_r <= degree_nxt;
    consistent2_r <= consistent1_r;
    synd1_2_r <= synd1_r;
    divisor2_r <= divisor2_nxt;
    divisor3_r <= divisor3_nxt;
    divisor4_r <= divisor4_nxt;
    scale_r <= scale_nxt;
    linear_coef_r <= linear_coef_nxt;
    sigma2_2_r <= sigma2_r;
    sigma3_2_r <= sigma3_r;
    const_coef_r <= const_coef_nxt;
    resolvent_det_r <= resolvent_det_nxt;
    affine_const_r <= affine_const_nxt;
    sigma3_resolvent_r <= sigma3_resolvent_nxt;
  end

  assign o_valid = valid2_r;
  assign o_degree = degree_r;
  assign o_consistent = consistent2_r;
  assign o_synd1 = synd1_2_r;
  assign o_divisor2 = divisor2_r;
  assign o_divisor3 = divisor3_r;
  assign o_divisor4 = divisor4_r;
  assign o_scale = scale_r;
  assign o_linear_coef = linear_coef_r;
  assign o_sigma2 = sigma2_2_r;
  assign o_sigma3 = sigma3_2_r;
  assign o_const_coef = const_coef_r;
  assign o_resolvent_det = resolvent_det_r;
  assign o_affine_const = affine_const_r;
  assign o_sigma3_resolvent = sigma3_resolvent_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The disable covers only the cycles in reset, so the cycle read by $past must be out of reset
  // too. The formatter is kept off because it splits $past calls over lines.
  // verilog_format: off
  a_degree_within_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid1_r && $past(i_rst_n && i_t_sel != T_4) |-> sigma4_r == '0);

  a_degree_within_t2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid1_r && $past(i_rst_n && i_t_sel == T_2) |-> sigma3_r == '0);
  // verilog_format: on

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
`endif

endmodule
