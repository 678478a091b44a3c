// One flip plane bank with its read-modify-write commit path and per-word valid bits.
module msn_hd_window_bank #(
    parameter  int TILE_W = 64,
    parameter  int DEPTH  = 36,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_commit_rd,       // commit stage 1
    input  logic [ADDR_W-1:0] i_commit_addr,
    input  logic [ADDR_W-1:0] i_commit_wr_addr,  // commit stage 3
    input  logic [TILE_W-1:0] i_commit_mask,
    input  logic              i_fill_rd,
    input  logic [ADDR_W-1:0] i_fill_addr,
    input  logic [ DEPTH-1:0] i_clear,
    output logic [TILE_W-1:0] o_rd_data
);

  logic              rd_en;
  logic              wr_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [TILE_W-1:0] ram_rd_data;
  logic [TILE_W-1:0] wr_data;
  logic [ DEPTH-1:0] valid_r;
  logic [ DEPTH-1:0] valid_nxt;
  logic              read_r;
  logic              commit_r;
  logic              commit_rr;
  logic              word_valid_r;
  logic [TILE_W-1:0] rd_data_r;

  assign rd_en   = i_rst_n && (i_commit_rd || i_fill_rd);
  assign wr_en   = i_rst_n && commit_rr;
  assign rd_addr = i_commit_rd ? i_commit_addr : i_fill_addr;
  assign wr_data = rd_data_r ^ i_commit_mask;

  msn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TILE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(i_commit_wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // VALID BITS
  // A fill read is the last use of a word for its block, so it clears the valid bit.
  always_comb begin
    valid_nxt = valid_r & ~i_clear;
    if (i_fill_rd) begin
      valid_nxt[rd_addr] = 1'b0;
    end
    if (commit_rr) begin
      valid_nxt[i_commit_wr_addr] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      read_r <= 1'b0;
      commit_r <= 1'b0;
      commit_rr <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      read_r <= rd_en;
      commit_r <= i_commit_rd;
      commit_rr <= commit_r;
    end
  end

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    word_valid_r <= valid_r[rd_addr];
    if (read_r) begin
      rd_data_r <= word_valid_r ? ram_rd_data : '0;
    end
  end

  assign o_rd_data = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  commit_addr_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_rd |-> int'(i_commit_addr) < DEPTH)
  else $error("commit read of word %0d beyond the bank depth", i_commit_addr);

  fill_addr_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_rd |-> int'(i_fill_addr) < DEPTH)
  else $error("fill read of word %0d beyond the bank depth", i_fill_addr);

  // The plane gives every bank one delayed write address, which must be the word this bank read
  // two cycles before. The disable covers only the cycles in reset, so both cycles read by $past
  // must be out of reset too. The formatter is kept off because it splits the $past call.
  // verilog_format: off
  write_back_addr_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit_rr && $past(i_rst_n) && $past(i_rst_n, 2)
                   |-> i_commit_wr_addr == $past(i_commit_addr, 2))
  else $error("commit write to word %0d, not the word read", i_commit_wr_addr);
  // verilog_format: on
`endif

endmodule
