// Arithmetic in GF(2^10) with x^10 + x^3 + 1 as combinational functions.
package msn_gf_pkg;

  import msn_pkg::GF_M;
  import msn_pkg::GF_POLY;
  import msn_gf_tables_pkg::*;

  typedef logic [GF_M-1:0] gf_t;
  typedef logic [GF_M-1:0][GF_M-1:0] gf_map_t;  // entry i is the image of alpha^i
  typedef logic [GF_M-1:0] gf_exp_t;  // exponent 0 to 1022
  typedef logic [GF_SUB_M-1:0] gf_sub_t;  // GF(32) coordinates

  localparam int PRODUCT_W = 2 * GF_M - 1;

  // MULTIPLY AND LINEAR MAPS
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [PRODUCT_W-1:0] product;
    product = '0;
    for (int i = 0; i < GF_M; i++) begin
      product ^= PRODUCT_W'({GF_M{a[i]}} & b) << i;
    end
    for (int k = PRODUCT_W - 1; k >= GF_M; k--) begin
      if (product[k]) product ^= PRODUCT_W'(GF_POLY) << (k - GF_M);
    end
    return product[GF_M-1:0];
  endfunction

  function automatic gf_t gf_map(gf_map_t map, gf_t x);
    gf_t result;
    result = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (x[i]) result ^= map[i];
    end
    return result;
  endfunction

  // x^(2^k)
  function automatic gf_t gf_frob(gf_t x, int k);
    case (k)
      0: return x;
      1: return gf_map(GF_FROB1_MAT, x);
      2: return gf_map(GF_FROB2_MAT, x);
      3: return gf_map(GF_FROB3_MAT, x);
      4: return gf_map(GF_FROB4_MAT, x);
      5: return gf_map(GF_FROB5_MAT, x);
      6: return gf_map(GF_FROB6_MAT, x);
      7: return gf_map(GF_FROB7_MAT, x);
      8: return gf_map(GF_FROB8_MAT, x);
      default: return gf_map(GF_FROB9_MAT, x);
    endcase
  endfunction

  function automatic gf_t gf_sq(gf_t x);
    return gf_frob(x, 1);
  endfunction

  function automatic gf_t gf_sqrt(gf_t x);
    return gf_frob(x, GF_M - 1);
  endfunction

  function automatic gf_t gf_cube(gf_t x);
    return gf_mul(gf_sq(x), x);
  endfunction

  function automatic logic gf_trace(gf_t x);
    return ^(x & GF_TRACE_MASK);
  endfunction

  // One root of y^2 + y = c, valid when gf_trace(c) is 0; the other root is y + 1.
  function automatic gf_t gf_quad(gf_t c);
    return gf_map(GF_QUAD_MAT, c);
  endfunction

  // x^114, the cube root of a cube
  function automatic gf_t gf_cube_root(gf_t x);
    return gf_mul(gf_mul(gf_frob(x, 1), gf_frob(x, 4)), gf_mul(gf_frob(x, 5), gf_frob(x, 6)));
  endfunction

  // SUBFIELD GF(32)
  function automatic gf_sub_t gf_sub_coords(gf_t x);
    gf_sub_t coords;
    for (int c = 0; c < GF_SUB_M; c++) coords[c] = ^(x & GF_SUB_PROJ[c]);
    return coords;
  endfunction

  // The norm x^33 lies in GF(32), so 1/x = x^32 / x^33 needs only a 32-entry table.
  function automatic gf_t gf_inv(gf_t x);
    gf_t x32;
    gf_sub_t norm_inv;
    gf_t result;
    x32 = gf_frob(x, 5);
    norm_inv = GF_SUB_INV[gf_sub_coords(gf_mul(x32, x))];
    result = '0;
    for (int i = 0; i < GF_SUB_M; i++) begin
      if (norm_inv[i]) result ^= gf_mul(GF_SUB_BASIS[i], x32);
    end
    return result;
  endfunction

  // Discrete log by e mod 31 (from the norm) and e mod 33 (from x^31 = x^32 / x), joined by CRT.
  // The result is undefined for x = 0.
  function automatic gf_exp_t gf_log(gf_t x);
    gf_t x32;
    gf_exp_t weight_sub;
    gf_exp_t weight_cycle;
    logic [GF_M:0] sum;
    logic [GF_M:0] sum_wrap;
    x32 = gf_frob(x, 5);
    weight_sub = GF_SUB_LOG_WEIGHT[gf_sub_coords(gf_mul(x32, x))];
    weight_cycle = '0;
    for (int j = 0; j < GF_CYCLE_NUM; j++) begin
      if (x32 == gf_mul(GF_CYCLE[j], x)) weight_cycle |= GF_CYCLE_WEIGHT[j];
    end
    sum = {1'b0, weight_sub} + {1'b0, weight_cycle};
    sum_wrap = sum + (GF_M + 1)'(1);
    return sum_wrap[GF_M] ? sum_wrap[GF_M-1:0] : sum[GF_M-1:0];
  endfunction

endpackage
