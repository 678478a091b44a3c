// One-read one-write RAM whose enables and addresses are registered for its own macros.
module msn_sd_ram_group #(
    parameter  int DEPTH  = 48,
    parameter  int WIDTH  = 384,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTROLS, a cycle ahead of the macro access
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,

    // DATA, in the cycle of the macro access
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [WIDTH-1:0] o_rd_data   // a cycle after the access
);

  // CONTROL REGISTERS
  // Every group holds its own copy of these registers, so that no cell drives the control pins
  // of more than one group of macros. The keep attribute stops Yosys from merging the copies
  // of different groups, which have the same inputs.
  logic              wr_en_r;
  logic              rd_en_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic              wr_en;
  logic              rd_en;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
      rd_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_en;
      rd_en_r <= i_rd_en;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    wr_addr_r <= i_wr_addr;
    rd_addr_r <= i_rd_addr;
  end

  // The macros stay idle in every cycle of a reset, the first one included, because the enable
  // registers take the reset one cycle late.
  assign wr_en = wr_en_r && i_rst_n;
  assign rd_en = rd_en_r && i_rst_n;

  // MACROS
  msn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(o_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH)
  else $error("write address %0d beyond depth %0d", i_wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_addr) < DEPTH)
  else $error("read address %0d beyond depth %0d", i_rd_addr, DEPTH);
`endif

endmodule
