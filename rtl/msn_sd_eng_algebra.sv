// Closed-form t = 2 decode of one test pattern with the extended parity rule, in two stages.
module msn_sd_eng_algebra
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  sd_gf_t     i_synd1,
    input  sd_gf_t     i_synd3,
    input  logic       i_parity,  // parity of all 256 bits of the test word
    output sd_decode_t o_decode   // two stages after the syndromes
);

  // STAGE 1: CUBE AND ITS INVERSE
  sd_gf_t synd1_r;
  sd_gf_t delta_r;  // S3 + S1^3
  sd_gf_t inv_cube_r;
  logic   parity_r;

  always_ff @(posedge i_clk) begin
    synd1_r    <= i_synd1;
    delta_r    <= i_synd3 ^ sd_gf_mul(sd_gf_sq(i_synd1), i_synd1);
    inv_cube_r <= sd_gf_inv_cube(i_synd1);
    parity_r   <= i_parity;
  end

  // STAGE 2: LOCATORS
  // z and z + 1 are both roots, so the locators S1 z and S1 z + S1 come out as a pair.
  sd_gf_t     quotient;
  sd_gf_t     root;
  logic       synd1_zero;
  logic       delta_zero;
  logic       none;
  logic       single;
  logic       double;
  sd_decode_t decode_nxt;

  assign quotient   = sd_gf_mul(delta_r, inv_cube_r);
  assign root       = sd_gf_map(SD_QUAD_MAP, quotient);
  assign synd1_zero = synd1_r == '0;
  assign delta_zero = delta_r == '0;
  assign none       = synd1_zero && delta_zero;
  assign single     = !synd1_zero && delta_zero;
  assign double     = !synd1_zero && !delta_zero && !sd_gf_trace(quotient);

  // An odd parity after the BCH corrections adds the parity position, which is a third
  // correction when two were found.
  always_comb begin
    decode_nxt.ok          = none || single || (double && !parity_r);
    decode_nxt.has_first   = single || (double && !parity_r);
    decode_nxt.has_second  = double && !parity_r;
    decode_nxt.parity_flip = (none && parity_r) || (single && !parity_r);
    decode_nxt.first       = single ? synd1_r : sd_gf_mul(synd1_r, root);
    decode_nxt.second      = decode_nxt.first ^ synd1_r;
  end

  sd_decode_t decode_r;

  always_ff @(posedge i_clk) decode_r <= decode_nxt;

  assign o_decode = decode_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  // verilog_format: off
  a_root_solves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] && double |-> (sd_gf_mul(root, root) ^ root) == quotient)
  else $error("quadratic root does not solve z^2 + z = c");

  a_locators_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] && decode_r.has_second |-> decode_r.first != decode_r.second
      && decode_r.first != '0 && decode_r.second != '0)
  else $error("two corrections at one position");

  a_at_most_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> 2'(decode_r.has_first) + 2'(decode_r.has_second) + 2'(decode_r.parity_flip) <= 2'd2)
  else $error("more than two corrections");
  // verilog_format: on
`endif

endmodule
