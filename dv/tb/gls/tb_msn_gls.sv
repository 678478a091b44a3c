// Reset check of one synthesized unit started from an all-X state.
`timescale 1ns / 10ps
module tb_msn_gls;

  parameter int CONTROL_W = 1;
  parameter int DATA_W = 1;
  parameter int RESET_CYCLES = 1;
  parameter int CHECK_CYCLES = 16;

  logic                 clk;
  logic                 rst_n;
  logic [CONTROL_W-1:0] control;
  logic [   DATA_W-1:0] data;
  int                   x_cycles;

  // The wrapper drives every other input to its idle value
  msn_gls_dut u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_control(control),
      .o_data   (data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RESET AND CHECK
  // Outputs are sampled at the falling edge, half a cycle after the last state change, because
  // the netlist has no delays.
  initial begin
    rst_n = 1'b0;
    x_cycles = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        x_cycles++;
        $display("GLS XCONTROL %0d %b", cycle, control);
      end
    end

    $display("GLS DATA %b", data);
    $display("GLS DONE %0d %0d", CHECK_CYCLES, x_cycles);
    $finish;
  end

endmodule
