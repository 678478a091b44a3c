// Egress elastic FIFO in two RAM banks.
module msn_rx_egress_fifo
  import msn_pkg::*;
#(
    parameter  int DEPTH   = 256,
    localparam int WORDS   = 2,
    localparam int LEVEL_W = $clog2(DEPTH) + 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_srst,
    input  logic [   WORDS-1:0]               i_write,
    input  logic [   WORDS-1:0][CLIENT_W-1:0] i_word,
    input  logic                              i_tuser,
    output logic                              o_valid,
    output logic [CLIENT_W-1:0]               o_data,
    output logic                              o_tuser,
    output logic [ LEVEL_W-1:0]               o_level
);

  localparam int BANK_DEPTH = DEPTH / WORDS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int ENTRY_W = CLIENT_W + 1;  // word and tuser

  // WRITE SIDE
  // Entry n lives in bank n mod 2, so two consecutive entries never share a bank.
  logic [    LEVEL_W-1:0]                  write_ptr_r;
  logic [    LEVEL_W-1:0]                  read_ptr_r;
  logic [            1:0]                  write_count;
  logic [   CLIENT_W-1:0]                  first_word;
  logic [      WORDS-1:0]                  bank_write;
  logic [      WORDS-1:0][BANK_ADDR_W-1:0] bank_write_addr;
  logic [      WORDS-1:0][    ENTRY_W-1:0] bank_write_data;
  logic [BANK_ADDR_W-1:0]                  second_addr;  // entry after the write pointer

  always_comb begin
    write_count = 2'(i_write[0]) + 2'(i_write[1]);
    first_word  = i_write[0] ? i_word[0] : i_word[1];
    second_addr = write_ptr_r[1+:BANK_ADDR_W] + BANK_ADDR_W'(write_ptr_r[0]);
    for (int b = 0; b < WORDS; b++) begin
      if (write_ptr_r[0] == 1'(b)) begin
        bank_write[b] = write_count != 2'd0;
        bank_write_addr[b] = write_ptr_r[1+:BANK_ADDR_W];
        bank_write_data[b] = {i_tuser, first_word};
      end else begin
        bank_write[b] = write_count == 2'd2;
        bank_write_addr[b] = second_addr;
        bank_write_data[b] = {i_tuser, i_word[1]};
      end
    end
  end

  // READ SIDE
  logic                          read_en;
  logic                          read_pending_r;
  logic                          read_bank_r;
  logic [WORDS-1:0][ENTRY_W-1:0] bank_read_data;

  always_comb begin
    o_level = write_ptr_r - read_ptr_r;
    read_en = o_level != '0;
  end

  for (genvar b = 0; b < WORDS; b++) begin : g_bank
    msn_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_write[b]),
        .i_wr_addr(bank_write_addr[b]),
        .i_wr_data(bank_write_data[b]),
        .i_rd_en  (read_en && (read_ptr_r[0] == 1'(b))),
        .i_rd_addr(read_ptr_r[1+:BANK_ADDR_W]),
        .o_rd_data(bank_read_data[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      write_ptr_r    <= '0;
      read_ptr_r     <= '0;
      read_pending_r <= 1'b0;
      read_bank_r    <= 1'b0;
      o_valid        <= 1'b0;
    end else begin
      write_ptr_r    <= write_ptr_r + LEVEL_W'(write_count);
      read_ptr_r     <= read_ptr_r + LEVEL_W'(read_en);
      read_pending_r <= read_en;
      read_bank_r    <= read_ptr_r[0];
      o_valid        <= read_pending_r;
    end
  end

  // The flag is reset so that the client output is known from reset on. The word is not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_tuser <= 1'b0;
    else if (read_pending_r) o_tuser <= bank_read_data[read_bank_r][CLIENT_W];
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) o_data <= bank_read_data[read_bank_r][CLIENT_W-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (DEPTH == WORDS * BANK_DEPTH && (1 << BANK_ADDR_W) == BANK_DEPTH);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   int'(o_level) + int'(write_count) <= DEPTH);
`endif

endmodule
