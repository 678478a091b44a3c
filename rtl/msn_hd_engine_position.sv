// Bit positions of the HD engine roots and the final checks of a decode.
module msn_hd_engine_position
  import msn_pkg::*;
  import msn_gf_pkg::*;
  import msn_hd_engine_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic                i_ok,
    input  degree_t             i_degree,
    input  gf_t     [T_MAX-1:0] i_root,
    input  m_sel_e              i_m_sel,
    input  t_sel_e              i_t_sel,
    input  logic                i_zero_column,
    input  logic                i_parity,
    input  logic    [TAG_W-1:0] i_tag,
    output logic                o_valid,
    output logic                o_ok,
    output degree_t             o_count,
    output pos_t    [T_MAX-1:0] o_pos,
    output logic    [T_MAX-1:0] o_pos_valid,
    output gf_t     [T_MAX-1:0] o_element,      // alpha^e of a BCH position, zero otherwise
    output logic    [TAG_W-1:0] o_tag
);

  // STAGE 9: LOGARITHMS
  gf_exp_t [T_MAX-1:0] exponent_nxt;

  always_comb begin
    for (int i = 0; i < T_MAX; i++) exponent_nxt[i] = gf_log(i_root[i]);
  end

  logic                valid9_r;
  logic                ok9_r;
  degree_t             degree9_r;
  gf_exp_t [T_MAX-1:0] exponent_r;
  gf_t     [T_MAX-1:0] root9_r;
  m_sel_e              m_sel9_r;
  t_sel_e              t_sel9_r;
  logic                zero_column9_r;
  logic                parity9_r;
  logic    [TAG_W-1:0] tag9_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid9_r <= 1'b0;
    end else begin
      valid9_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ok9_r <= i_ok;
    degree9_r <= i_degree;
    exponent_r <= exponent_nxt;
    root9_r <= i_root;
    m_sel9_r <= i_m_sel;
    t_sel9_r <= i_t_sel;
    zero_column9_r <= i_zero_column;
    parity9_r <= i_parity;
    tag9_r <= i_tag;
  end

  // STAGE 10: RANGE, PARITY AND COUNT
  pos_t                last_exponent;  // 2m - 2, exponent of bit 0
  pos_t                column_exponent;  // m - 1, lowest exponent of the column half
  pos_t                parity_pos;  // 2m - 1
  pos_t    [T_MAX-1:0] root_pos;
  logic    [T_MAX-1:0] root_bad;
  logic                parity_flip;
  degree_t             count;
  logic                ok_nxt;
  degree_t             count_nxt;
  pos_t    [T_MAX-1:0] pos_nxt;
  logic    [T_MAX-1:0] pos_valid_nxt;
  gf_t     [T_MAX-1:0] element_nxt;

  assign last_exponent = POS_W'(2 * mode_m(m_sel9_r) - 2);
  assign column_exponent = POS_W'(mode_m(m_sel9_r) - 1);
  assign parity_pos = POS_W'(2 * mode_m(m_sel9_r) - 1);

  always_comb begin
    for (int i = 0; i < T_MAX; i++) begin
      root_pos[i] = last_exponent - POS_W'(exponent_r[i]);
      root_bad[i] = DEGREE_W'(i) < degree9_r && (POS_W'(exponent_r[i]) > last_exponent
          || (zero_column9_r && POS_W'(exponent_r[i]) >= column_exponent));
    end
  end

  assign parity_flip = parity9_r ^ degree9_r[0];
  assign count = degree9_r + DEGREE_W'(parity_flip);
  assign ok_nxt = ok9_r && root_bad == '0 && count <= DEGREE_W'(mode_t_value(t_sel9_r));
  assign count_nxt = ok_nxt ? count : '0;

  always_comb begin
    for (int i = 0; i < T_MAX; i++) begin
      pos_valid_nxt[i] = ok_nxt && DEGREE_W'(i) < count;
      if (!pos_valid_nxt[i]) pos_nxt[i] = '0;
      else if (DEGREE_W'(i) < degree9_r) pos_nxt[i] = root_pos[i];
      else pos_nxt[i] = parity_pos;
      element_nxt[i] = (pos_valid_nxt[i] && DEGREE_W'(i) < degree9_r) ? root9_r[i] : '0;
    end
  end

  logic                valid10_r;
  logic                ok10_r;
  degree_t             count_r;
  pos_t    [T_MAX-1:0] pos_r;
  logic    [T_MAX-1:0] pos_valid_r;
  gf_t     [T_MAX-1:0] element_r;
  logic    [TAG_W-1:0] tag10_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid10_r <= 1'b0;
    end else begin
      valid10_r <= valid9_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ok10_r <= ok_nxt;
    count_r <= count_nxt;
    pos_r <= pos_nxt;
    pos_valid_r <= pos_valid_nxt;
    element_r <= element_nxt;
    tag10_r <= tag9_r;
  end

  assign o_valid = valid10_r;
  assign o_ok = ok10_r;
  assign o_count = count_r;
  assign o_pos = pos_r;
  assign o_pos_valid = pos_valid_r;
  assign o_element = element_r;
  assign o_tag = tag10_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DEGREE_W:0] pos_valid_count;

  always_comb begin
    pos_valid_count = '0;
    for (int i = 0; i < T_MAX; i++) pos_valid_count += (DEGREE_W + 1)'(o_pos_valid[i]);
  end

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> pos_valid_count == (DEGREE_W + 1)'(o_count));

  a_pos_valid_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> ((o_pos_valid + 1'b1) & o_pos_valid) == '0);

  a_fail_is_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_ok |-> o_pos_valid == '0);

  a_element_with_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> (o_pos_valid[0] || o_element[0] == '0)
                   && (o_pos_valid[1] || o_element[1] == '0)
                   && (o_pos_valid[2] || o_element[2] == '0)
                   && (o_pos_valid[3] || o_element[3] == '0));

  a_pos_in_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid9_r && ok_nxt |-> (pos_valid_nxt[0] == 1'b0 || pos_nxt[0] <= parity_pos)
                   && (pos_valid_nxt[1] == 1'b0 || pos_nxt[1] <= parity_pos)
                   && (pos_valid_nxt[2] == 1'b0 || pos_nxt[2] <= parity_pos)
                   && (pos_valid_nxt[3] == 1'b0 || pos_nxt[3] <= parity_pos));
`endif

endmodule
