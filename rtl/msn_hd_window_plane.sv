// Flip plane banks with read-modify-write commits, fill reads and per-word valid bits.
module msn_hd_window_plane #(
    parameter  int LINES     = 128,
    parameter  int TILES     = 8,
    parameter  int TILE_W    = 64,
    parameter  int SLOTS     = 9,
    parameter  int GROUPS    = 4,
    localparam int DEPTH     = SLOTS * GROUPS,
    localparam int ADDR_W    = $clog2(DEPTH),
    localparam int SLOT_ID_W = $clog2(SLOTS)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic [    LINES-1:0][ TILES-1:0]             i_commit_rd_en,  // commit stage 1
    input  logic [   ADDR_W-1:0]                         i_commit_addr,
    input  logic [    LINES-1:0][ TILES-1:0][TILE_W-1:0] i_commit_mask,   // commit stage 3
    input  logic [          1:0]                         i_fill_rd_en,
    input  logic [          1:0][ADDR_W-1:0]             i_fill_addr,
    input  logic [    TILES-1:0]                         i_fill_tile_en,
    input  logic                                         i_clear_en,
    input  logic [SLOT_ID_W-1:0]                         i_clear_slot,
    output logic [    LINES-1:0][ TILES-1:0][TILE_W-1:0] o_rd_data
);

  localparam int HALF = LINES / 2;

  // SLOT OF EVERY ADDRESS
  logic [DEPTH-1:0] slot_hit;

  always_comb begin
    for (int a = 0; a < DEPTH; a++) begin
      slot_hit[a] = i_clear_en && (i_clear_slot == SLOT_ID_W'(a / GROUPS));
    end
  end

  // BANKS
  for (genvar line = 0; line < LINES; line++) begin : g_line
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      localparam int H = line / HALF;

      logic              fill_rd;
      logic              commit_rd;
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
      logic [ADDR_W-1:0] addr_r;
      logic [ADDR_W-1:0] addr_rr;
      logic              word_valid_r;
      logic [TILE_W-1:0] rd_data_r;

      assign commit_rd = i_commit_rd_en[line][tile];
      assign fill_rd = i_fill_rd_en[H] && i_fill_tile_en[tile];
      assign rd_en = i_rst_n && (commit_rd || fill_rd);
      assign wr_en = i_rst_n && commit_rr;
      assign rd_addr = commit_rd ? i_commit_addr : i_fill_addr[H];
      assign wr_data = rd_data_r ^ i_commit_mask[line][tile];

      msn_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(TILE_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en),
          .i_wr_addr(addr_rr),
          .i_wr_data(wr_data),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_addr),
          .o_rd_data(ram_rd_data)
      );

      // VALID BITS
      // A fill read is the last use of a word for its block, so it clears the valid bit.
      always_comb begin
        valid_nxt = valid_r & ~slot_hit;
        if (fill_rd) begin
          valid_nxt[rd_addr] = 1'b0;
        end
        if (commit_rr) begin
          valid_nxt[addr_rr] = 1'b1;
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
          commit_r <= commit_rd;
          commit_rr <= commit_r;
        end
      end

      // READ PIPELINE
      always_ff @(posedge i_clk) begin
        addr_r <= rd_addr;
        addr_rr <= addr_r;
        word_valid_r <= valid_r[rd_addr];
        if (read_r) begin
          rd_data_r <= word_valid_r ? ram_rd_data : '0;
        end
      end

      assign o_rd_data[line][tile] = rd_data_r;

      // ASSERTIONS
`ifndef SYNTHESIS
      one_read_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_rd && fill_rd))
      else $error("bank %0d/%0d read by a commit and the output in one cycle", line, tile);

      rmw_hazard_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       rd_en |-> !(commit_r && addr_r == rd_addr) &&
                                 !(commit_rr && addr_rr == rd_addr))
      else $error("bank %0d/%0d read of word %0d with a write pending", line, tile, rd_addr);
`endif
    end
  end

endmodule
