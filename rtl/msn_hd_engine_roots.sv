// Roots of the HD engine locator in closed form, with no search over the code.
module msn_hd_engine_roots
  import msn_pkg::*;
  import msn_gf_pkg::*;
  import msn_gf_tables_pkg::GF_OMEGA;
  import msn_gf_tables_pkg::GF_OMEGA_SQ;
  import msn_hd_engine_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  degree_t             i_degree,
    input  logic                i_consistent,
    input  gf_t                 i_synd1,
    input  gf_t                 i_divisor2,
    input  gf_t                 i_divisor3,
    input  gf_t                 i_divisor4,
    input  gf_t                 i_scale,
    input  gf_t                 i_linear_coef,
    input  gf_t                 i_sigma2,
    input  gf_t                 i_sigma3,
    input  gf_t                 i_const_coef,
    input  gf_t                 i_resolvent_det,
    input  gf_t                 i_affine_const,
    input  gf_t                 i_sigma3_resolvent,
    output logic                o_valid,
    output logic                o_ok,                // exactly degree distinct roots
    output degree_t             o_degree,
    output gf_t     [T_MAX-1:0] o_root               // alpha^e, entries below o_degree
);

  // Degree 2 solves y^2 + y = c directly. Degrees 3 and 4 share one cubic
  // z^3 + linear z + const = 0 solved as z = cbrt(const y) + cbrt(const (y + 1))
  // with y^2 + y = linear^3 / const^2. For degree 3 it is the depressed locator.
  // For degree 4 it gives the kernel of an affine quartic, reached by the shift
  // x + sqrt(sigma3 / S1) and an inversion (or directly when S1 = 0), and one
  // more pair of quadratics gives a particular root.

  localparam int FIRST = LOCATOR_LATENCY + 1;
  localparam int LAST = LOCATOR_LATENCY + ROOTS_LATENCY;

  // VALID AND CARRIED FIELDS
  logic    [LAST:FIRST] valid_r;
  degree_t              degree_r    [LAST:FIRST];
  logic                 consistent_r[LAST:FIRST];
  gf_t                  synd1_r     [LAST:FIRST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:FIRST], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    degree_r[FIRST] <= i_degree;
    consistent_r[FIRST] <= i_consistent;
    synd1_r[FIRST] <= i_synd1;
    for (int s = FIRST + 1; s <= LAST; s++) begin
      degree_r[s] <= degree_r[s-1];
      consistent_r[s] <= consistent_r[s-1];
      synd1_r[s] <= synd1_r[s-1];
    end
  end

  // STAGE 3: INVERSE
  gf_t divisor;
  gf_t inverse_nxt;
  gf_t scaled_cube;
  gf_t numerator_nxt;
  gf_t cubic_linear_nxt;
  gf_t cubic_const_nxt;

  always_comb begin
    unique case (i_degree)
      DEGREE_W'(2): divisor = i_divisor2;
      DEGREE_W'(3): divisor = i_divisor3;
      default: divisor = i_divisor4;
    endcase
  end

  assign inverse_nxt = gf_inv(divisor);
  assign scaled_cube = gf_mul(i_scale, gf_cube(i_linear_coef));
  assign numerator_nxt = i_degree == DEGREE_W'(2) ? i_sigma2 : scaled_cube;
  assign cubic_linear_nxt = gf_mul(gf_mul(i_scale, i_linear_coef), divisor);
  assign cubic_const_nxt = i_degree == DEGREE_W'(2) ? i_synd1 : gf_mul(i_scale, gf_sq(divisor));

  gf_t  inverse_r;
  logic divisor_zero_r;
  gf_t  numerator_r;
  gf_t  cubic_linear3_r;
  gf_t  cubic_const3_r;
  gf_t  const_coef_r;
  gf_t  resolvent_det_r;
  gf_t  affine_const_r;
  gf_t  sigma3_resolvent_r;
  gf_t  sigma3_r;

  always_ff @(posedge i_clk) begin
    inverse_r <= inverse_nxt;
    divisor_zero_r <= divisor == '0;
    numerator_r <= numerator_nxt;
    cubic_linear3_r <= cubic_linear_nxt;
    cubic_const3_r <= cubic_const_nxt;
    const_coef_r <= i_const_coef;
    resolvent_det_r <= i_resolvent_det;
    affine_const_r <= i_affine_const;
    sigma3_resolvent_r <= i_sigma3_resolvent;
    sigma3_r <= i_sigma3;
  end

  // STAGE 4: CUBE ARGUMENTS AND SCALES
  gf_t ratio;
  gf_t half;
  gf_t cube_arg1_nxt;
  gf_t linear_pow5;
  gf_t linear_pow85_nxt;
  gf_t scale_inv;  // 1 / scale
  gf_t inverse_sq;
  gf_t const_inv_nxt;
  gf_t affine_ratio_nxt;
  gf_t shift_nxt;
  gf_t cubic_back_nxt;
  gf_t affine_back_nxt;

  assign ratio = gf_mul(numerator_r, inverse_r);
  assign half = gf_quad(ratio);
  assign cube_arg1_nxt = gf_mul(cubic_const3_r, half);

  assign linear_pow5 = gf_mul(cubic_linear3_r, gf_frob(cubic_linear3_r, 2));
  assign linear_pow85_nxt = gf_mul(linear_pow5, gf_frob(linear_pow5, 4));

  assign scale_inv = gf_mul(resolvent_det_r, inverse_r);
  assign inverse_sq = gf_sq(inverse_r);
  assign const_inv_nxt = gf_mul(scale_inv, inverse_sq);
  assign affine_ratio_nxt = gf_mul(gf_mul(affine_const_r, inverse_sq), gf_sq(scale_inv));
  assign shift_nxt = gf_sqrt(gf_mul(sigma3_resolvent_r, inverse_r));
  assign cubic_back_nxt = gf_mul(const_coef_r, inverse_r);
  assign affine_back_nxt = gf_mul(sigma3_r, inverse_r);

  logic ratio_trace_r;
  logic divisor_zero4_r;
  gf_t  cube_arg1_r;
  gf_t  cube_arg2_r;
  gf_t  linear_pow85_r;
  gf_t  cubic_linear4_r;
  gf_t  cubic_const4_r;
  gf_t  const_inv4_r;
  gf_t  affine_ratio4_r;
  gf_t  shift4_r;
  gf_t  cubic_back4_r;
  gf_t  affine_back4_r;
  gf_t  inverse_sq4_r;

  always_ff @(posedge i_clk) begin
    ratio_trace_r <= gf_trace(ratio);
    divisor_zero4_r <= divisor_zero_r;
    cube_arg1_r <= cube_arg1_nxt;
    cube_arg2_r <= cube_arg1_nxt ^ cubic_const3_r;
    linear_pow85_r <= linear_pow85_nxt;
    cubic_linear4_r <= cubic_linear3_r;
    cubic_const4_r <= cubic_const3_r;
    const_inv4_r <= const_inv_nxt;
    affine_ratio4_r <= affine_ratio_nxt;
    shift4_r <= shift_nxt;
    cubic_back4_r <= cubic_back_nxt;
    affine_back4_r <= affine_back_nxt;
    inverse_sq4_r <= inverse_sq;
  end

  // STAGE 5: CUBE ROOTS
  gf_t cube_root1;
  gf_t cube_root2;
  gf_t character;  // linear^341, the cube class of linear
  gf_t cube_root2_fixed;
  gf_t kernel0_nxt;
  gf_t kernel1_nxt;

  assign cube_root1 = gf_cube_root(cube_arg1_r);
  assign cube_root2 = gf_cube_root(cube_arg2_r);
  assign character  = gf_mul(cubic_linear4_r, gf_frob(linear_pow85_r, 2));

  // The product of the two cube roots must equal the linear coefficient.
  always_comb begin
    if (character == GF_OMEGA) cube_root2_fixed = gf_mul(cube_root2, GF_OMEGA_SQ);
    else if (character == GF_OMEGA_SQ) cube_root2_fixed = gf_mul(cube_root2, GF_OMEGA);
    else cube_root2_fixed = cube_root2;
  end

  assign kernel0_nxt = cube_root1 ^ cube_root2_fixed;
  assign kernel1_nxt = gf_mul(cube_root1, GF_OMEGA) ^ gf_mul(cube_root2_fixed, GF_OMEGA_SQ);

  gf_t  kernel0_r;
  gf_t  kernel1_r;
  logic ratio_trace5_r;
  logic divisor_zero5_r;
  gf_t  cube_arg1_5_r;
  gf_t  cubic_linear5_r;
  gf_t  cubic_const5_r;
  gf_t  const_inv5_r;
  gf_t  affine_ratio5_r;
  gf_t  shift5_r;
  gf_t  cubic_back5_r;
  gf_t  affine_back5_r;
  gf_t  inverse_sq5_r;

  always_ff @(posedge i_clk) begin
    kernel0_r <= kernel0_nxt;
    kernel1_r <= kernel1_nxt;
    ratio_trace5_r <= ratio_trace_r;
    divisor_zero5_r <= divisor_zero4_r;
    cube_arg1_5_r <= cube_arg1_r;
    cubic_linear5_r <= cubic_linear4_r;
    cubic_const5_r <= cubic_const4_r;
    const_inv5_r <= const_inv4_r;
    affine_ratio5_r <= affine_ratio4_r;
    shift5_r <= shift4_r;
    cubic_back5_r <= cubic_back4_r;
    affine_back5_r <= affine_back4_r;
    inverse_sq5_r <= inverse_sq4_r;
  end

  // STAGE 6: CUBIC ROOTS AND FIRST QUADRATIC
  gf_t        kernel2;
  gf_t        kernel0_sq;
  gf_t        lambda;  // kernel1 kernel2
  gf_t        first_arg;
  gf_t        first_half;
  gf_t        second_part_a_nxt;
  gf_t        second_part_b_nxt;
  gf_t        cubic_value;
  logic       cubic_zero_nxt;
  gf_t  [2:0] cubic_root_nxt;

  assign kernel2 = kernel0_r ^ kernel1_r;
  assign kernel0_sq = gf_sq(kernel0_r);
  assign cubic_value = gf_mul(kernel0_sq, kernel0_r) ^ gf_mul(cubic_linear5_r, kernel0_r);
  assign cubic_zero_nxt = (cubic_value ^ cubic_const5_r) == '0;

  assign cubic_root_nxt[0] = gf_mul(kernel0_r, cubic_back5_r) ^ synd1_r[FIRST+2];
  assign cubic_root_nxt[1] = gf_mul(kernel1_r, cubic_back5_r) ^ synd1_r[FIRST+2];
  assign cubic_root_nxt[2] = gf_mul(kernel2, cubic_back5_r) ^ synd1_r[FIRST+2];

  // Affine quartic L(r) = const: L = N2(N1(r)), N1(r) = r^2 + kernel0 r, N2(u) = u^2 + lambda u
  assign lambda = kernel0_sq ^ cubic_linear5_r;
  assign first_arg = gf_mul(affine_ratio5_r, kernel0_sq);
  assign first_half = gf_quad(first_arg);
  assign second_part_a_nxt = gf_mul(first_half, gf_sq(lambda));
  assign second_part_b_nxt = gf_mul(lambda, gf_sq(const_inv5_r));

  logic       cubic_zero_r;
  logic       first_trace_r;
  gf_t        second_part_a_r;
  gf_t        second_part_b_r;
  gf_t  [2:0] cubic_root_r;
  gf_t        kernel0_6_r;
  gf_t        kernel1_6_r;
  logic       ratio_trace6_r;
  logic       divisor_zero6_r;
  gf_t        cube_arg1_6_r;
  gf_t        shift6_r;
  gf_t        affine_back6_r;
  gf_t        inverse_sq6_r;

  always_ff @(posedge i_clk) begin
    cubic_zero_r <= cubic_zero_nxt;
    first_trace_r <= gf_trace(first_arg);
    second_part_a_r <= second_part_a_nxt;
    second_part_b_r <= second_part_b_nxt;
    cubic_root_r <= cubic_root_nxt;
    kernel0_6_r <= kernel0_r;
    kernel1_6_r <= kernel1_r;
    ratio_trace6_r <= ratio_trace5_r;
    divisor_zero6_r <= divisor_zero5_r;
    cube_arg1_6_r <= cube_arg1_5_r;
    shift6_r <= shift5_r;
    affine_back6_r <= affine_back5_r;
    inverse_sq6_r <= inverse_sq5_r;
  end

  // STAGE 7: PARTICULAR ROOT
  gf_t second_arg;
  gf_t particular;
  gf_t [T_MAX-1:0] affine_root_nxt;

  assign second_arg = gf_mul(second_part_a_r, second_part_b_r);
  assign particular = gf_mul(kernel0_6_r, gf_quad(second_arg));

  assign affine_root_nxt[0] = particular;
  assign affine_root_nxt[1] = particular ^ kernel0_6_r;
  assign affine_root_nxt[2] = particular ^ kernel1_6_r;
  assign affine_root_nxt[3] = particular ^ kernel0_6_r ^ kernel1_6_r;

  gf_t  [T_MAX-1:0] affine_root_r;
  logic             second_trace_r;
  logic             first_trace7_r;
  logic             cubic_zero7_r;
  gf_t  [      2:0] cubic_root7_r;
  logic             ratio_trace7_r;
  logic             divisor_zero7_r;
  gf_t              cube_arg1_7_r;
  gf_t              shift7_r;
  gf_t              affine_back7_r;
  gf_t              inverse_sq7_r;

  always_ff @(posedge i_clk) begin
    affine_root_r <= affine_root_nxt;
    second_trace_r <= gf_trace(second_arg);
    first_trace7_r <= first_trace_r;
    cubic_zero7_r <= cubic_zero_r;
    cubic_root7_r <= cubic_root_r;
    ratio_trace7_r <= ratio_trace6_r;
    divisor_zero7_r <= divisor_zero6_r;
    cube_arg1_7_r <= cube_arg1_6_r;
    shift7_r <= shift6_r;
    affine_back7_r <= affine_back6_r;
    inverse_sq7_r <= inverse_sq6_r;
  end

  // STAGE 8: BACK SUBSTITUTION AND SELECT
  // With S1 != 0 the affine roots are r_i = mu / (X_i + shift) and the product of
  // all four is mu / inverse^2, so X_i = shift + inverse^2 times the other three.
  gf_t pair01;
  gf_t pair23;
  gf_t [T_MAX-1:0] scaled;
  gf_t [T_MAX-1:0] shifted_root;
  gf_t [T_MAX-1:0] direct_root;
  gf_t [T_MAX-1:0] root_nxt;
  logic ok_nxt;

  assign pair01 = gf_mul(affine_root_r[0], affine_root_r[1]);
  assign pair23 = gf_mul(affine_root_r[2], affine_root_r[3]);

  always_comb begin
    for (int i = 0; i < T_MAX; i++) begin
      scaled[i] = gf_mul(affine_root_r[i], inverse_sq7_r);
      direct_root[i] = gf_mul(affine_root_r[i], affine_back7_r);
    end
  end

  assign shifted_root[0] = shift7_r ^ gf_mul(pair23, scaled[1]);
  assign shifted_root[1] = shift7_r ^ gf_mul(pair23, scaled[0]);
  assign shifted_root[2] = shift7_r ^ gf_mul(pair01, scaled[3]);
  assign shifted_root[3] = shift7_r ^ gf_mul(pair01, scaled[2]);

  always_comb begin
    root_nxt = '0;
    unique case (degree_r[LAST-1])
      DEGREE_W'(1): begin
        root_nxt[0] = synd1_r[LAST-1];
      end
      DEGREE_W'(2): begin
        root_nxt[0] = cube_arg1_7_r;
        root_nxt[1] = cube_arg1_7_r ^ synd1_r[LAST-1];
      end
      DEGREE_W'(3): begin
        root_nxt[2:0] = cubic_root7_r;
      end
      DEGREE_W'(4): begin
        root_nxt = synd1_r[LAST-1] == '0 ? direct_root : shifted_root;
      end
      default: ;
    endcase
  end

  always_comb begin
    ok_nxt = consistent_r[LAST-1];
    if (degree_r[LAST-1] >= DEGREE_W'(2)) begin
      ok_nxt = ok_nxt && !divisor_zero7_r && !ratio_trace7_r;
    end
    if (degree_r[LAST-1] >= DEGREE_W'(3)) begin
      ok_nxt = ok_nxt && cubic_zero7_r;
    end
    if (degree_r[LAST-1] == DEGREE_W'(4)) begin
      ok_nxt = ok_nxt && !first_trace7_r && !second_trace_r;
    end
  end

  gf_t  [T_MAX-1:0] root_r;
  logic             ok_r;

  always_ff @(posedge i_clk) begin
    root_r <= root_nxt;
    ok_r   <= ok_nxt;
  end

  assign o_valid = valid_r[LAST];
  assign o_ok = ok_r;
  assign o_degree = degree_r[LAST];
  assign o_root = root_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##ROOTS_LATENCY o_valid);

  a_degree_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_degree <= DEGREE_W'(T_MAX));

  a_roots_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_ok && o_degree == DEGREE_W'(T_MAX) |-> !(|{
                     o_root[0] == '0, o_root[1] == '0, o_root[2] == '0, o_root[3] == '0}));

  a_roots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_ok && o_degree == DEGREE_W'(T_MAX) |-> !(|{
                     o_root[0] == o_root[1], o_root[0] == o_root[2], o_root[0] == o_root[3],
                     o_root[1] == o_root[2], o_root[1] == o_root[3], o_root[2] == o_root[3]}));
`endif

endmodule
