// HD component decoder engine, one component per cycle.
module msn_hd_engine
  import msn_pkg::*;
  import msn_gf_pkg::*;
  import msn_hd_engine_pkg::*;
  import msn_hd_sched_pkg::PAIR_ID_W;
  import msn_hd_sched_pkg::pair_id_t;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic     [SYND_W-1:0] i_synd,         // S1, S3, S5, S7, then parity at the top
    input  m_sel_e                i_m_sel,
    input  t_sel_e                i_t_sel,
    input  logic                  i_zero_column,  // column half belongs to an all-zero block
    input  pair_id_t              i_tag,
    output logic                  o_valid,
    output logic                  o_ok,
    output degree_t               o_count,
    output pos_t     [ T_MAX-1:0] o_pos,
    output logic     [ T_MAX-1:0] o_pos_valid,
    output gf_t      [ T_MAX-1:0] o_element,      // alpha^e of a BCH position, zero otherwise
    output pair_id_t              o_tag
);

  localparam int SIDE_DELAY = LOCATOR_LATENCY + ROOTS_LATENCY;

  // LOCATOR
  logic    locator_valid;
  degree_t locator_degree;
  logic    locator_consistent;
  gf_t     locator_synd1;
  gf_t     locator_divisor2;
  gf_t     locator_divisor3;
  gf_t     locator_divisor4;
  gf_t     locator_scale;
  gf_t     locator_linear_coef;
  gf_t     locator_sigma2;
  gf_t     locator_sigma3;
  gf_t     locator_const_coef;
  gf_t     locator_resolvent_det;
  gf_t     locator_affine_const;
  gf_t     locator_sigma3_resolvent;

  msn_hd_engine_locator u_locator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_valid),
      .i_synd            (i_synd[BCH_PAR_MAX-1:0]),
      .i_t_sel           (i_t_sel),
      .o_valid           (locator_valid),
      .o_degree          (locator_degree),
      .o_consistent      (locator_consistent),
      .o_synd1           (locator_synd1),
      .o_divisor2        (locator_divisor2),
      .o_divisor3        (locator_divisor3),
      .o_divisor4        (locator_divisor4),
      .o_scale           (locator_scale),
      .o_linear_coef     (locator_linear_coef),
      .o_sigma2          (locator_sigma2),
      .o_sigma3          (locator_sigma3),
      .o_const_coef      (locator_const_coef),
      .o_resolvent_det   (locator_resolvent_det),
      .o_affine_const    (locator_affine_const),
      .o_sigma3_resolvent(locator_sigma3_resolvent)
  );

  // ROOTS
  logic                roots_valid;
  logic                roots_ok;
  degree_t             roots_degree;
  gf_t     [T_MAX-1:0] roots_root;

  msn_hd_engine_roots u_roots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (locator_valid),
      .i_degree          (locator_degree),
      .i_consistent      (locator_consistent),
      .i_synd1           (locator_synd1),
      .i_divisor2        (locator_divisor2),
      .i_divisor3        (locator_divisor3),
      .i_divisor4        (locator_divisor4),
      .i_scale           (locator_scale),
      .i_linear_coef     (locator_linear_coef),
      .i_sigma2          (locator_sigma2),
      .i_sigma3          (locator_sigma3),
      .i_const_coef      (locator_const_coef),
      .i_resolvent_det   (locator_resolvent_det),
      .i_affine_const    (locator_affine_const),
      .i_sigma3_resolvent(locator_sigma3_resolvent),
      .o_valid           (roots_valid),
      .o_ok              (roots_ok),
      .o_degree          (roots_degree),
      .o_root            (roots_root)
  );

  // SIDEBAND DELAY
  m_sel_e   m_sel_r      [SIDE_DELAY];
  t_sel_e   t_sel_r      [SIDE_DELAY];
  logic     zero_column_r[SIDE_DELAY];
  logic     parity_r     [SIDE_DELAY];
  pair_id_t tag_r        [SIDE_DELAY];

  always_ff @(posedge i_clk) begin
    m_sel_r[0] <= i_m_sel;
    t_sel_r[0] <= i_t_sel;
    zero_column_r[0] <= i_zero_column;
    parity_r[0] <= i_synd[SYND_W-1];
    tag_r[0] <= i_tag;
    for (int s = 1; s < SIDE_DELAY; s++) begin
      m_sel_r[s] <= m_sel_r[s-1];
      t_sel_r[s] <= t_sel_r[s-1];
      zero_column_r[s] <= zero_column_r[s-1];
      parity_r[s] <= parity_r[s-1];
      tag_r[s] <= tag_r[s-1];
    end
  end

  // POSITIONS
  msn_hd_engine_position #(
      .TAG_W(PAIR_ID_W)
  ) u_position (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (roots_valid),
      .i_ok         (roots_ok),
      .i_degree     (roots_degree),
      .i_root       (roots_root),
      .i_m_sel      (m_sel_r[SIDE_DELAY-1]),
      .i_t_sel      (t_sel_r[SIDE_DELAY-1]),
      .i_zero_column(zero_column_r[SIDE_DELAY-1]),
      .i_parity     (parity_r[SIDE_DELAY-1]),
      .i_tag        (tag_r[SIDE_DELAY-1]),
      .o_valid      (o_valid),
      .o_ok         (o_ok),
      .o_count      (o_count),
      .o_pos        (o_pos),
      .o_pos_valid  (o_pos_valid),
      .o_element    (o_element),
      .o_tag        (o_tag)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##HD_ENGINE_LATENCY o_valid);

  a_no_spurious_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_valid |-> ##HD_ENGINE_LATENCY !o_valid);

  a_modes_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_m_sel <= M_512 && i_t_sel <= T_4);

  a_count_within_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_count <= DEGREE_W'(T_MAX));
`endif

endmodule
