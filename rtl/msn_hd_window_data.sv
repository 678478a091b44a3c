// Received-bit plane, one bank per row modulo the largest beat.
module msn_hd_window_data
  import msn_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // The package holds the product value; the parameter lets a reduced build override it.
    parameter  int M_MAX     = 512,
    // verilator lint_on VARHIDDEN
    parameter  int SLOTS     = 9,
    localparam int BANKS     = BEAT_ROWS_MAX,
    localparam int BANK_W    = $clog2(BANKS),
    localparam int GROUPS    = M_MAX / BANKS,
    localparam int DEPTH     = SLOTS * GROUPS,
    localparam int ADDR_W    = $clog2(DEPTH),
    localparam int GROUP_W   = $clog2(GROUPS),
    localparam int SLOT_ID_W = $clog2(SLOTS),
    localparam int COUNT_W   = $clog2(BANKS + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_wr_en,
    input  logic [SLOT_ID_W-1:0]            i_wr_slot,
    input  logic [    ROW_W-1:0]            i_wr_row,
    input  logic [  COUNT_W-1:0]            i_wr_rows,
    input  logic [    BANKS-1:0][M_MAX-1:0] i_wr_data,  // beat order
    input  logic                            i_rd_en,
    input  logic [SLOT_ID_W-1:0]            i_rd_slot,
    input  logic [    ROW_W-1:0]            i_rd_row,
    input  logic [  COUNT_W-1:0]            i_rd_rows,
    output logic [    BANKS-1:0][M_MAX-1:0] o_rd_data   // beat order, two cycles after the read
);

  logic [BANK_W-1:0] rd_row_low_r;
  logic [BANK_W-1:0] rd_row_low_rr;
  logic [BANKS-1:0][M_MAX-1:0] bank_rd_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ BANK_W-1:0] wr_index;
    logic [ BANK_W-1:0] rd_index;
    logic [GROUP_W-1:0] wr_group;
    logic [GROUP_W-1:0] rd_group;
    logic               wr_en;
    logic               rd_en;
    logic [ ADDR_W-1:0] wr_addr;
    logic [ ADDR_W-1:0] rd_addr;
    logic [  M_MAX-1:0] ram_rd_data;
    logic               read_r;
    logic [  M_MAX-1:0] rd_data_r;

    // ROW OF THIS BANK IN THE BEAT
    assign wr_index = BANK_W'(bank) - i_wr_row[BANK_W-1:0];
    assign rd_index = BANK_W'(bank) - i_rd_row[BANK_W-1:0];
    assign wr_group = GROUP_W'((i_wr_row + ROW_W'(wr_index)) >> BANK_W);
    assign rd_group = GROUP_W'((i_rd_row + ROW_W'(rd_index)) >> BANK_W);
    assign wr_en = i_rst_n && i_wr_en && (COUNT_W'(wr_index) < i_wr_rows);
    assign rd_en = i_rst_n && i_rd_en && (COUNT_W'(rd_index) < i_rd_rows);
    assign wr_addr = {i_wr_slot, wr_group};
    assign rd_addr = {i_rd_slot, rd_group};

    msn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(M_MAX)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(i_wr_data[wr_index]),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(ram_rd_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
      end else begin
        read_r <= rd_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_r) begin
        rd_data_r <= ram_rd_data;
      end
    end

    assign bank_rd_data[bank] = rd_data_r;
  end

  // BEAT ORDER
  always_ff @(posedge i_clk) begin
    rd_row_low_r  <= i_rd_row[BANK_W-1:0];
    rd_row_low_rr <= rd_row_low_r;
  end

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      o_rd_data[k] = bank_rd_data[rd_row_low_rr+BANK_W'(k)];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  wr_rows_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_en |-> i_wr_rows != '0 && i_wr_rows <= COUNT_W'(BANKS))
  else $error("ingest beat with %0d rows", i_wr_rows);

  rd_rows_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_en |-> i_rd_rows != '0 && i_rd_rows <= COUNT_W'(BANKS))
  else $error("output beat with %0d rows", i_rd_rows);

  wr_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_slot) < SLOTS)
  else $error("ingest into slot %0d", i_wr_slot);
`endif

endmodule
