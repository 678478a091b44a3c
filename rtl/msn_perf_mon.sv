// Event counters of the monitor with their software snapshot.
module msn_perf_mon
  import msn_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [CNT_NUM-1:0][CNT_ADD_W-1:0] i_cnt_add,
    input  logic                              i_snapshot,
    output logic [CNT_NUM-1:0][    CNT_W-1:0] o_snapshot
);

  localparam int HALF_W = CNT_W / 2;

  // INPUT STAGE
  logic [CNT_NUM-1:0][CNT_ADD_W-1:0] add_r;
  logic                              snapshot_r;

  // COUNTER HALVES
  logic [CNT_NUM-1:0][   HALF_W-1:0] low_r;
  logic [CNT_NUM-1:0][   HALF_W-1:0] low_nxt;
  logic [CNT_NUM-1:0]                carry_r;  // low half wrapped in the previous cycle
  logic [CNT_NUM-1:0]                carry_nxt;
  logic [CNT_NUM-1:0][   HALF_W-1:0] high_r;
  logic [CNT_NUM-1:0][   HALF_W-1:0] high_nxt;

  // SNAPSHOT
  logic [CNT_NUM-1:0][    CNT_W-1:0] snapshot_value_r;
  logic [CNT_NUM-1:0][    CNT_W-1:0] snapshot_value_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_r      <= '0;
      snapshot_r <= 1'b0;
    end else begin
      add_r      <= i_cnt_add;
      snapshot_r <= i_snapshot;
    end
  end

  // ADDERS
  // The carry out of the low half is added to the high half one cycle later, so each
  // adder is 32 bits wide. The high half plus the pending carry is the exact count of
  // every increment before the current one, which is the value a snapshot takes.
  always_comb begin
    for (int i = 0; i < CNT_NUM; i++) begin
      {carry_nxt[i], low_nxt[i]} = {1'b0, low_r[i]} + (HALF_W + 1)'(add_r[i]);
      high_nxt[i] = high_r[i] + HALF_W'(carry_r[i]);
      snapshot_value_nxt[i] = snapshot_value_r[i];
      if (snapshot_r) begin
        snapshot_value_nxt[i] = {high_nxt[i], low_r[i]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r            <= '0;
      carry_r          <= '0;
      high_r           <= '0;
      snapshot_value_r <= '0;
    end else begin
      low_r            <= low_nxt;
      carry_r          <= carry_nxt;
      high_r           <= high_nxt;
      snapshot_value_r <= snapshot_value_nxt;
    end
  end

  assign o_snapshot = snapshot_value_r;

  // ASSERTIONS
  // The formatter is kept off below because it splits $past and $stable calls over lines.
  // verilog_format: off
`ifndef SYNTHESIS
  logic [CNT_NUM-1:0][CNT_W-1:0] live_value;

  always_comb begin
    for (int i = 0; i < CNT_NUM; i++) begin
      live_value[i] = {high_r[i], low_r[i]} + {CNT_W'(carry_r[i]) << HALF_W};
    end
  end

  for (genvar i = 0; i < CNT_NUM; i++) begin : g_check
    no_lost_increment_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> live_value[i] == $past(live_value[i]) + CNT_W'($past(add_r[i])))
    else $error("counter %0d lost an increment", i);

    snapshot_value_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $past(snapshot_r) |-> o_snapshot[i] == $past(live_value[i]))
    else $error("snapshot %0d differs from the live count", i);
  end
`endif
  // verilog_format: on

endmodule
