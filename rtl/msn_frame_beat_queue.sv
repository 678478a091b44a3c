// Beat queue in flops with the oldest entry always in slot 0, so the output comes from a register.
module msn_frame_beat_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_srst,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] write_slot;
  logic [DEPTH-1:0] take_input;
  logic pop;

  assign o_valid = count_r != '0;
  assign o_data = entry_r[0];
  assign pop = o_valid && i_ready;

  // WRITE SLOT
  assign write_slot = pop ? count_r - COUNT_W'(1) : count_r;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      take_input[i] = i_valid && (write_slot == COUNT_W'(i));
    end
  end

  assign count_nxt = count_r + COUNT_W'(i_valid) - COUNT_W'(pop);

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    if (i < DEPTH - 1) begin : g_inner
      always_ff @(posedge i_clk) begin
        if (take_input[i]) entry_r[i] <= i_data;
        else if (pop) entry_r[i] <= entry_r[i+1];
      end
    end else begin : g_tail
      always_ff @(posedge i_clk) begin
        if (take_input[i]) entry_r[i] <= i_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) count_r <= '0;
    else count_r <= count_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid && !pop |-> count_r < COUNT_W'(DEPTH));

  a_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
