// One-read one-write synchronous RAM with registered read data.
module msn_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef MSN_ASAP7_MACROS

  // MACRO TILES
  // The fakeram7 macros have a single address port, so a read and a write in one cycle
  // cannot share them. The array is tiled onto fakeregfile_128x64, the largest
  // one-read one-write macro of the PDK.
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
  localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PAD_W = TILE_COLS * TILE_WIDTH;
  localparam int ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  logic [TILE_ADDR_W-1:0] wr_tile_addr;
  logic [TILE_ADDR_W-1:0] rd_tile_addr;
  logic [  ROW_SEL_W-1:0] wr_row;
  logic [  ROW_SEL_W-1:0] rd_row;
  logic [  ROW_SEL_W-1:0] rd_row_r;
  logic [      PAD_W-1:0] wr_data_pad;
  logic [      PAD_W-1:0] tile_rd_data [TILE_ROWS];

  // ADDRESS SPLIT
  if (ADDR_W > TILE_ADDR_W) begin : g_deep
    assign wr_tile_addr = i_wr_addr[TILE_ADDR_W-1:0];
    assign rd_tile_addr = i_rd_addr[TILE_ADDR_W-1:0];
    assign wr_row = ROW_SEL_W'(i_wr_addr[ADDR_W-1:TILE_ADDR_W]);
    assign rd_row = ROW_SEL_W'(i_rd_addr[ADDR_W-1:TILE_ADDR_W]);
  end else begin : g_shallow
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);
    assign wr_row = '0;
    assign rd_row = '0;
  end

  assign wr_data_pad = PAD_W'(i_wr_data);

  // TILE ARRAY
  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
    for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
      fakeregfile_128x64 u_tile (
          .rclk     (i_clk),
          .ren_in   (i_rd_en && (rd_row == ROW_SEL_W'(row))),
          .raddr_in (rd_tile_addr),
          .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_wr_en && (wr_row == ROW_SEL_W'(row))),
          .waddr_in (wr_tile_addr),
          .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}})
      );
    end
  end

  // READ ROW SELECT
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_row_r <= rd_row;
    end
  end

  assign o_rd_data = tile_rd_data[rd_row_r][WIDTH-1:0];

`else

  // BEHAVIOURAL ARRAY
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  // A read of the address written in the same cycle returns the old word. The output is
  // undefined after a cycle without a read, as it is on the macros.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end else begin
      o_rd_data <= 'x;
    end
  end

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  wr_addr_range_a :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH)
  else $error("write address %0d beyond depth %0d", i_wr_addr, DEPTH);

  rd_addr_range_a :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH)
  else $error("read address %0d beyond depth %0d", i_rd_addr, DEPTH);
`endif

endmodule
