// Reduction of a residue modulo g_4 to the generator of one value of t.
module msn_hd_enc_reduce
  import msn_pkg::*;
#(
    parameter t_sel_e T_SEL = T_4
) (
    input  logic [BCH_PAR_MAX-1:0] i_value,      // remainder modulo g_4
    output logic [BCH_PAR_MAX-1:0] o_remainder,  // remainder modulo g_t, upper bits zero
    output logic                   o_parity      // even parity of o_remainder
);

  localparam int DEGREE = GF_M * mode_t_value(T_SEL);

  function automatic logic [BCH_PAR_MAX:0] generator();
    unique case (T_SEL)
      T_2:     return (BCH_PAR_MAX + 1)'(GEN_POLY_T2);
      T_3:     return (BCH_PAR_MAX + 1)'(GEN_POLY_T3);
      default: return GEN_POLY_T4;
    endcase
  endfunction

  // Column j of the map is x^j mod g_t.
  function automatic logic [BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] reduce_masks();
    logic [BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] masks;
    logic [BCH_PAR_MAX:0] power;
    logic [BCH_PAR_MAX:0] top;
    top   = (BCH_PAR_MAX + 1)'(1) << DEGREE;
    power = (BCH_PAR_MAX + 1)'(1);
    for (int j = 0; j < BCH_PAR_MAX; j++) begin
      for (int i = 0; i < BCH_PAR_MAX; i++) masks[i][j] = power[i];
      power = power << 1;
      if (|(power & top)) power = power ^ generator();
    end
    return masks;
  endfunction

  function automatic logic [BCH_PAR_MAX-1:0] parity_mask(
      logic [BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] masks);
    logic [BCH_PAR_MAX-1:0] parity;
    parity = '0;
    for (int i = 0; i < BCH_PAR_MAX; i++) parity ^= masks[i];
    return parity;
  endfunction

  localparam logic [BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] REDUCE_MASK = reduce_masks();
  localparam logic [BCH_PAR_MAX-1:0] PARITY_MASK = parity_mask(REDUCE_MASK);

  always_comb begin
    for (int i = 0; i < BCH_PAR_MAX; i++) o_remainder[i] = ^(i_value & REDUCE_MASK[i]);
    o_parity = ^(i_value & PARITY_MASK);
  end

endmodule
