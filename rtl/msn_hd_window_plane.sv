// Flip plane of LINES x TILES banks with shared commit addresses and fill reads.
module msn_hd_window_plane #(
    parameter  int LINES       = 128,
    parameter  int TILES       = 8,
    parameter  int TILE_W      = 64,
    parameter  int SLOTS       = 9,
    parameter  int GROUPS      = 4,
    parameter  int FILL_GROUPS = 2,
    localparam int DEPTH       = SLOTS * GROUPS,
    localparam int ADDR_W      = $clog2(DEPTH),
    localparam int SLOT_ID_W   = $clog2(SLOTS)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic [      LINES-1:0][ TILES-1:0]             i_commit_rd_en,  // commit stage 1
    input  logic [     ADDR_W-1:0]                         i_commit_addr,
    input  logic [      LINES-1:0][ TILES-1:0][TILE_W-1:0] i_commit_mask,   // commit stage 3
    input  logic [FILL_GROUPS-1:0]                         i_fill_rd_en,
    input  logic [FILL_GROUPS-1:0][ADDR_W-1:0]             i_fill_addr,
    input  logic [      TILES-1:0]                         i_fill_tile_en,
    input  logic                                           i_clear_en,
    input  logic [  SLOT_ID_W-1:0]                         i_clear_slot,
    output logic [      LINES-1:0][ TILES-1:0][TILE_W-1:0] o_rd_data
);

  localparam int GROUP_LINES = LINES / FILL_GROUPS;
  localparam int BANKS = LINES * TILES;

`ifndef SYNTHESIS
  logic [BANKS-1:0] both_reads;
  logic [BANKS-1:0] pending_write;
`endif

  // SLOT OF EVERY ADDRESS
  logic [DEPTH-1:0] slot_hit;

  always_comb begin
    for (int a = 0; a < DEPTH; a++) begin
      slot_hit[a] = i_clear_en && (i_clear_slot == SLOT_ID_W'(a / GROUPS));
    end
  end

  // COMMIT ADDRESS
  // Every bank a commit reads uses the same address, so one delayed copy serves all writes.
  logic [ADDR_W-1:0] commit_addr_r;
  logic [ADDR_W-1:0] commit_addr_rr;

  always_ff @(posedge i_clk) begin
    commit_addr_r  <= i_commit_addr;
    commit_addr_rr <= commit_addr_r;
  end

  // BANKS
  for (genvar line = 0; line < LINES; line++) begin : g_line
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      localparam int G = line / GROUP_LINES;

      logic fill_rd;

      assign fill_rd = i_fill_rd_en[G] && i_fill_tile_en[tile];

      msn_hd_window_bank #(
          .TILE_W(TILE_W),
          .DEPTH (DEPTH)
      ) u_bank (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_commit_rd     (i_commit_rd_en[line][tile]),
          .i_commit_addr   (i_commit_addr),
          .i_commit_wr_addr(commit_addr_rr),
          .i_commit_mask   (i_commit_mask[line][tile]),
          .i_fill_rd       (fill_rd),
          .i_fill_addr     (i_fill_addr[G]),
          .i_clear         (slot_hit),
          .o_rd_data       (o_rd_data[line][tile])
      );

      // CHECK TERMS
      // The commit stages of the bank are repeated here for the hazard check.
`ifndef SYNTHESIS
      logic              commit_rd;
      logic              rd_en;
      logic [ADDR_W-1:0] rd_addr;
      logic              commit_r;
      logic              commit_rr;

      assign commit_rd = i_commit_rd_en[line][tile];
      assign rd_en = i_rst_n && (commit_rd || fill_rd);
      assign rd_addr = commit_rd ? i_commit_addr : i_fill_addr[G];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          commit_r  <= 1'b0;
          commit_rr <= 1'b0;
        end else begin
          commit_r  <= commit_rd;
          commit_rr <= commit_r;
        end
      end

      assign both_reads[line*TILES+tile] = commit_rd && fill_rd;
      assign pending_write[line*TILES+tile] = rd_en && ((commit_r && commit_addr_r == rd_addr) ||
                                                        (commit_rr && commit_addr_rr == rd_addr));
`endif
    end
  end

  // ASSERTIONS
  // The checks of all banks are gathered into two vectors to keep the simulation model small.
  // Bank b is line b / TILES, tile b mod TILES.
`ifndef SYNTHESIS
  function automatic int first_bank(logic [BANKS-1:0] hits);
    for (int b = 0; b < BANKS; b++) if (hits[b]) return b;
    return -1;
  endfunction

  one_read_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) both_reads == '0)
  else $error("bank %0d read by a commit and the output in one cycle", first_bank(both_reads));

  rmw_hazard_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_write == '0)
  else $error("bank %0d read with a write pending", first_bank(pending_write));
`endif

endmodule
