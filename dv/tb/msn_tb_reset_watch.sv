// Port recorder for the cycles around a short pulse of i_rst_n.
module msn_tb_reset_watch (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_tx_tvalid,
    input logic        i_tx_tready,
    input logic [31:0] i_tx_index,  // bits 31:0 of the client word offered
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pready
);

  localparam int CYCLES = 4;  // from the first cycle with i_rst_n low

  // SETTINGS
  bit armed = 1'b0;  // record from the next cycle with i_rst_n low

  // RECORD
  // Entry c holds the values of cycle k + c, sampled by the edge that ends it, where k is the
  // first cycle with i_rst_n low after arming.
  int          recorded = 0;
  logic        rst_n   [CYCLES];
  logic        tvalid  [CYCLES];
  logic        tready  [CYCLES];
  logic [31:0] tindex  [CYCLES];
  logic        psel    [CYCLES];
  logic        penable [CYCLES];
  logic        pready  [CYCLES];

  always @(posedge i_clk) begin
    if (armed && (recorded != 0 || !i_rst_n)) begin
      rst_n[recorded]   = i_rst_n;
      tvalid[recorded]  = i_tx_tvalid;
      tready[recorded]  = i_tx_tready;
      tindex[recorded]  = i_tx_index;
      psel[recorded]    = i_psel;
      penable[recorded] = i_penable;
      pready[recorded]  = i_pready;
      recorded++;
      if (recorded == CYCLES) armed = 1'b0;
    end
  end

  task automatic arm();
    recorded = 0;
    armed    = 1'b1;
  endtask

  // cycle after k, 1 or 2, in which the transfer offered in cycle k + 1 completed, or 0
  function automatic int client_done();
    for (int c = 1; c < CYCLES; c++) begin
      if (tvalid[c] && tready[c]) return (c <= 2 && tindex[c] == tindex[1]) ? c : 0;
      if (!tvalid[c] || tindex[c] != tindex[1]) return 0;
    end
    return 0;
  endfunction

  function automatic int apb_done();
    for (int c = 1; c <= 2; c++) if (psel[c] && penable[c] && pready[c]) return c;
    return 0;
  endfunction

endmodule
