// Slot sequencer of the HD decoder, one slot per cycle.
module msn_hd_sched_slots
  import msn_pkg::*;
  import msn_hd_sched_pkg::*;
#(
    parameter int E = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // PERIOD
    input logic                        i_tick,
    input logic                        i_halt,      // with the tick: no period follows
    input logic                        i_stop,      // no slot issues after this cycle
    input logic       [  WINDOW_W-1:0] i_window,
    input logic       [  PASSES_W-1:0] i_passes,
    input m_sel_e                      i_m_sel,
    input t_sel_e                      i_t_sel,
    input pair_info_t [WINDOW_MAX-1:0] i_pair_info,

    // ISSUE
    output logic                       o_issue_valid,
    output pair_id_t                   o_issue_pair,
    output pair_id_t                   o_issue_prev,
    output logic                       o_issue_prev_valid,
    output pair_id_t                   o_issue_next,
    output logic                       o_issue_next_valid,
    output win_slot_t                  o_issue_slot,
    output win_slot_t                  o_issue_prev_slot,
    output logic      [     ROW_W-1:0] o_issue_first,
    output m_sel_e                     o_issue_m_sel,
    output t_sel_e                     o_issue_t_sel,
    output logic                       o_issue_zero_column,
    output logic                       o_issue_final_column,
    output logic                       o_slot,                // a slot cycle, issued or idle
    output logic      [PAIR_IDX_W-1:0] o_slot_pair            // pair k of the slot
);

  localparam int E_LOG = $clog2(E);
  localparam int GROUPS_MAX = M_MAX / E;
  localparam int GROUP_W = $clog2(GROUPS_MAX + 1);
  localparam int K_W = PAIR_IDX_W + 1;

  // PERIOD SETTINGS
  // The tick is TICK_LEAD cycles ahead of P(n). The ages move at the tick and the pair table one
  // cycle later, so the counters restart two cycles before P(n) and the first slot issues in P(n).
  logic                  tick_r;
  logic                  halt_r;
  logic   [     K_W-1:0] pairs_r;
  logic   [PASSES_W-1:0] passes_r;
  logic   [ GROUP_W-1:0] groups_r;
  m_sel_e                m_sel_r;
  t_sel_e                t_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      tick_r   <= 1'b0;
      halt_r   <= 1'b0;
      pairs_r  <= '0;
      passes_r <= '0;
      groups_r <= '0;
      m_sel_r  <= M_512;
      t_sel_r  <= T_2;
    end else begin
      tick_r <= i_tick && !i_stop;
      halt_r <= i_halt;
      if (tick_r) begin
        pairs_r  <= K_W'(i_window - 1'b1);
        passes_r <= i_passes;
        groups_r <= GROUP_W'(mode_m(i_m_sel) >> E_LOG);
        m_sel_r  <= i_m_sel;
        t_sel_r  <= i_t_sel;
      end
    end
  end

  // COUNTERS
  // Pairs go odd k ascending, then even k ascending, in every pass.
  logic                active_r;
  logic [ GROUP_W-1:0] group_r;
  logic [     K_W-1:0] k_r;
  logic [PASSES_W-1:0] pass_r;
  logic                last_group;
  logic                last_odd;
  logic                last_pair;
  logic                last_pass;

  always_comb begin
    last_group = group_r == groups_r - 1'b1;
    last_odd   = k_r[0] && (k_r + K_W'(2) > pairs_r);
    last_pair  = !k_r[0] && (k_r + K_W'(2) > pairs_r);
    last_pass  = pass_r + 1'b1 >= passes_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      active_r <= 1'b0;
      group_r  <= '0;
      k_r      <= K_W'(1);
      pass_r   <= '0;
    end else if (i_stop) begin
      active_r <= 1'b0;
    end else if (tick_r) begin
      active_r <= !halt_r;
      group_r  <= '0;
      k_r      <= K_W'(1);
      pass_r   <= '0;
    end else if (active_r) begin
      if (!last_group) begin
        group_r <= group_r + 1'b1;
      end else begin
        group_r <= '0;
        if (last_pair) begin
          k_r    <= K_W'(1);
          pass_r <= pass_r + 1'b1;
          if (last_pass) active_r <= 1'b0;
        end else if (last_odd) begin
          k_r <= K_W'(2);
        end else begin
          k_r <= k_r + K_W'(2);
        end
      end
    end
  end

  // ISSUE REGISTER
  pair_info_t pair;

  assign pair = i_pair_info[k_r[PAIR_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_issue_valid <= 1'b0;
      o_slot        <= 1'b0;
    end else begin
      o_issue_valid <= active_r && !i_stop && pair.exists;
      o_slot        <= active_r && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_issue_pair         <= pair.entry;
    o_issue_prev         <= pair.prev;
    o_issue_prev_valid   <= pair.prev_valid;
    o_issue_next         <= pair.next;
    o_issue_next_valid   <= pair.next_valid;
    o_issue_slot         <= pair.slot;
    o_issue_prev_slot    <= pair.prev_slot;
    o_issue_first        <= ROW_W'(group_r) << E_LOG;
    o_issue_m_sel        <= m_sel_r;
    o_issue_t_sel        <= t_sel_r;
    o_issue_zero_column  <= pair.zero_column;
    o_issue_final_column <= k_r == K_W'(1);
    o_slot_pair          <= k_r[PAIR_IDX_W-1:0];
  end

  // PARAMETER CHECKS
  if ((E & (E - 1)) != 0 || E < 2 || E > M_MIN || M_MIN % E != 0) begin : g_engine_check
    $error("E must be a power of two that divides every m");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pair_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   active_r |-> k_r != '0 && k_r <= pairs_r)
  else $error("pair %0d of %0d", k_r, pairs_r);

  a_passes_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) active_r |-> passes_r != '0)
  else $error("period without passes");
`endif

endmodule
