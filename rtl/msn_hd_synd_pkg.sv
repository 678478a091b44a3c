// Field helpers of the syndrome store, valid for any field degree up to 10.
package msn_hd_synd_pkg;

  localparam int SYND_GF_M_MAX = 10;
  localparam int SYND_GF_SIZE_MAX = 1 << SYND_GF_M_MAX;
  localparam int SYND_PRODUCT_W = 2 * SYND_GF_M_MAX - 1;

  typedef logic [SYND_GF_M_MAX-1:0] synd_gf_t;
  typedef logic [SYND_GF_SIZE_MAX-1:0][SYND_GF_M_MAX-1:0] synd_gf_table_t;

  // Entry i is alpha^(step * i). The step may be negative.
  function automatic synd_gf_table_t synd_pow_table(int field_m, int poly, int step);
    synd_gf_table_t exp_table;
    synd_gf_table_t result;
    int order;
    int value;
    int exponent;
    order = (1 << field_m) - 1;
    value = 1;
    for (int i = 0; i < SYND_GF_SIZE_MAX; i++) begin
      exp_table[i] = '0;
      result[i] = '0;
    end
    for (int i = 0; i < order; i++) begin
      exp_table[i] = SYND_GF_M_MAX'(value);
      value = value << 1;
      if (((value >> field_m) & 1) != 0) value = value ^ poly;
    end
    for (int i = 0; i < (1 << field_m); i++) begin
      exponent = (step * i) % order;
      if (exponent < 0) exponent = exponent + order;
      result[i] = exp_table[exponent];
    end
    return result;
  endfunction

  // Operands and result use the low field_m bits.
  function automatic synd_gf_t synd_gf_mul(int field_m, logic [SYND_GF_M_MAX:0] poly, synd_gf_t a,
                                           synd_gf_t b);
    logic [SYND_PRODUCT_W-1:0] product;
    logic [SYND_PRODUCT_W-1:0] poly_wide;
    product   = '0;
    poly_wide = SYND_PRODUCT_W'(poly);
    for (int i = 0; i < field_m; i++) begin
      if (a[i]) product = product ^ (SYND_PRODUCT_W'(b) << i);
    end
    for (int k = 2 * field_m - 2; k >= field_m; k--) begin
      if (product[k]) product = product ^ (poly_wide << (k - field_m));
    end
    return product[SYND_GF_M_MAX-1:0];
  endfunction

  // Squaring is linear, so only the reduction of the spread bits is left.
  function automatic synd_gf_t synd_gf_square(int field_m, logic [SYND_GF_M_MAX:0] poly,
                                              synd_gf_t a);
    logic [SYND_PRODUCT_W-1:0] product;
    logic [SYND_PRODUCT_W-1:0] poly_wide;
    product   = '0;
    poly_wide = SYND_PRODUCT_W'(poly);
    for (int i = 0; i < field_m; i++) product[2*i] = a[i];
    for (int k = 2 * field_m - 2; k >= field_m; k--) begin
      if (product[k]) product = product ^ (poly_wide << (k - field_m));
    end
    return product[SYND_GF_M_MAX-1:0];
  endfunction

  // Supported block sizes are m_max, m_max - step and so on, select 0 being the smallest.
  function automatic int synd_m_value(int m_max, int step, int num, int select);
    return m_max - step * (num - 1 - select);
  endfunction

  // Largest row count up to rows_max that divides m and fits the beat.
  function automatic int synd_rows_per_beat(int m, int rows_max, int beat_w);
    int rows;
    rows = 1;
    for (int k = 1; k <= rows_max; k++) begin
      if (k * m <= beat_w && m % k == 0) rows = k;
    end
    return rows;
  endfunction

endpackage
