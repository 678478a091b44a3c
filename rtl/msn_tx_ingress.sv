// Client stream sink and elastic FIFO that offers two head words per cycle.
module msn_tx_ingress
  import msn_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_srst,
    input  logic [    CLIENT_W-1:0]               i_tx_tdata,
    input  logic                                  i_tx_tvalid,
    output logic                                  o_tx_tready,
    output logic [FIFO_LEVEL_W-1:0]               o_level,
    output logic [             1:0]               o_head_valid,
    output logic [             1:0][CLIENT_W-1:0] o_head_data,
    input  logic [             1:0]               i_pop,
    output logic                                  o_word_taken
);

  localparam int DEPTH = 512;
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = DEPTH / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PTR_W = $clog2(DEPTH) + 1;  // word index plus wrap bit
  localparam int FREE_MIN = 8;
  localparam int QUEUE_DEPTH = 8;  // prefetched words, heads included
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int READ_MAX = 2;

  logic flush;
  logic accept;
  logic [1:0] pop_count;

  // INPUT REGISTER
  logic in_valid_r;
  logic [CLIENT_W-1:0] in_data_r;

  // RAM POINTERS
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;  // next word to read from the banks
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] ram_count;

  // BANK PORTS
  logic [BANKS-1:0] bank_wr_en;
  logic [BANK_ADDR_W-1:0] bank_wr_addr;
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_rd_addr;
  logic [BANKS-1:0][CLIENT_W-1:0] bank_rd_data;

  // READ PIPELINE
  logic [QUEUE_CNT_W-1:0] credit;
  logic [1:0] issue_count;
  logic [1:0] read_count_r;  // words leaving the banks
  logic read_first_r;  // bank of the older word
  logic [BANKS-1:0] read_en_r;
  logic [1:0] fetch_count_r;  // words in the bank registers
  logic fetch_first_r;
  logic [BANKS-1:0][CLIENT_W-1:0] fetch_data_r;
  logic [1:0][CLIENT_W-1:0] fetch_word;

  // PREFETCH QUEUE
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic [QUEUE_CNT_W-1:0] queue_count_nxt;
  logic [QUEUE_CNT_W-1:0] queue_keep;
  logic [CLIENT_W-1:0] queue_r[QUEUE_DEPTH];
  logic [CLIENT_W-1:0] queue_nxt[QUEUE_DEPTH];
  logic [1:0] head_valid_r;

  // LEVEL AND READY
  logic [FIFO_LEVEL_W-1:0] level_r;
  logic [FIFO_LEVEL_W-1:0] level_nxt;
  logic tready_r;

  assign flush = !i_rst_n || i_srst;
  assign o_tx_tready = tready_r && i_rst_n && !i_srst;
  assign accept = i_tx_tvalid && o_tx_tready;
  assign pop_count = i_pop;

  // INPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (flush) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_data_r <= i_tx_tdata;
    end
  end

  assign o_word_taken = in_valid_r;

  // BANK WRITE
  // Word w is stored in bank w[0] at row w / 2.
  assign wr_ptr_nxt   = wr_ptr_r + PTR_W'(in_valid_r);
  assign bank_wr_addr = wr_ptr_r[1+:BANK_ADDR_W];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_wr_en[b] = in_valid_r && (wr_ptr_r[0] == b[0]);
    end
  end

  // READ ISSUE
  // Reads are issued against credits for the queue that count only registered state, so
  // i_pop never reaches the RAM enables. Eight queue entries cover the four-cycle credit
  // loop at two words per cycle.
  assign ram_count = wr_ptr_r - rd_ptr_r;
  assign credit = QUEUE_CNT_W'(QUEUE_DEPTH) - queue_count_r - QUEUE_CNT_W'(read_count_r)
      - QUEUE_CNT_W'(fetch_count_r);

  always_comb begin
    issue_count = 2'(READ_MAX);
    if (ram_count < PTR_W'(issue_count)) begin
      issue_count = 2'(ram_count);
    end
    if (credit < QUEUE_CNT_W'(issue_count)) begin
      issue_count = 2'(credit);
    end
  end

  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(issue_count);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rd_en[b] = (issue_count == 2'd2) || ((issue_count == 2'd1) && (rd_ptr_r[0] == b[0]));
    end
    bank_rd_addr[0] = rd_ptr_r[1+:BANK_ADDR_W] + BANK_ADDR_W'(rd_ptr_r[0]);
    bank_rd_addr[1] = rd_ptr_r[1+:BANK_ADDR_W];
  end

  // BANKS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    msn_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CLIENT_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr),
        .i_wr_data(in_data_r),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(bank_rd_addr[b]),
        .o_rd_data(bank_rd_data[b])
    );
  end

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (flush) begin
      read_count_r  <= '0;
      read_first_r  <= 1'b0;
      read_en_r     <= '0;
      fetch_count_r <= '0;
      fetch_first_r <= 1'b0;
    end else begin
      read_count_r  <= issue_count;
      read_first_r  <= rd_ptr_r[0];
      read_en_r     <= bank_rd_en;
      fetch_count_r <= read_count_r;
      fetch_first_r <= read_first_r;
    end
  end

  // The bank outputs are registered here before any logic uses them.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (read_en_r[b]) begin
        fetch_data_r[b] <= bank_rd_data[b];
      end
    end
  end

  assign fetch_word[0] = fetch_data_r[fetch_first_r];
  assign fetch_word[1] = fetch_data_r[!fetch_first_r];

  // PREFETCH QUEUE
  // Entry 0 is the oldest word. Popped entries shift out and fetched words fill in behind
  // the kept ones.
  assign queue_keep = queue_count_r - QUEUE_CNT_W'(pop_count);
  assign queue_count_nxt = queue_keep + QUEUE_CNT_W'(fetch_count_r);

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_nxt[i] = queue_r[i];
      if (i < int'(queue_keep)) begin
        queue_nxt[i] = queue_r[i+int'(pop_count)];
      end else if (i == int'(queue_keep)) begin
        queue_nxt[i] = fetch_word[0];
      end else if (i == int'(queue_keep) + 1) begin
        queue_nxt[i] = fetch_word[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      queue_count_r <= '0;
      head_valid_r  <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
      head_valid_r  <= {queue_count_nxt >= QUEUE_CNT_W'(2), queue_count_nxt != '0};
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head_data[0] = queue_r[0];
  assign o_head_data[1] = queue_r[1];

  // LEVEL AND READY
  assign level_nxt = level_r + FIFO_LEVEL_W'(accept) - FIFO_LEVEL_W'(pop_count);

  always_ff @(posedge i_clk) begin
    if (flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      tready_r <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
      tready_r <= level_nxt <= FIFO_LEVEL_W'(DEPTH - FREE_MIN);
    end
  end

  assign o_level = level_r;

  // ASSERTIONS
  // The formatter is kept off below because it splits $past and $stable calls over lines.
  // verilog_format: off
`ifndef SYNTHESIS
  logic client_waiting;

  assign client_waiting = i_tx_tvalid && !o_tx_tready;

  // The client takes the block reset at the port, a cycle ahead of the registered copy on
  // i_rst_n, and can drop a waiting word in that cycle. The hold is therefore checked a cycle
  // late, where the disable sees the copy.
  client_hold_a :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    client_waiting |-> ##2 ($past(i_tx_tvalid) && $past(i_tx_tdata) == $past(i_tx_tdata, 2)))
  else $error("client dropped or changed a word before it was taken");

  no_overflow_a :
  assert property (@(posedge i_clk) disable iff (flush) accept |-> level_r < FIFO_LEVEL_W'(DEPTH))
  else $error("word taken with the FIFO full");

  ram_range_a :
  assert property (@(posedge i_clk) disable iff (flush) ram_count <= PTR_W'(DEPTH))
  else $error("bank pointers %0d apart", ram_count);

  pop_range_a :
  assert property (@(posedge i_clk) disable iff (flush)
    32'(i_pop) <= 32'(o_head_valid[0]) + 32'(o_head_valid[1]))
  else $error("pop of %0d with head valid %b", i_pop, o_head_valid);

  head_order_a :
  assert property (@(posedge i_clk) disable iff (flush) o_head_valid[1] |-> o_head_valid[0])
  else $error("second head valid without the first");

  queue_credit_a :
  assert property (@(posedge i_clk) disable iff (flush)
    32'(queue_count_r) + 32'(read_count_r) + 32'(fetch_count_r) <= QUEUE_DEPTH)
  else $error("prefetch queue over its credit");

  level_consistent_a :
  assert property (@(posedge i_clk) disable iff (flush)
    32'(level_r) == 32'(in_valid_r) + 32'(ram_count) + 32'(read_count_r)
        + 32'(fetch_count_r) + 32'(queue_count_r))
  else $error("level %0d does not match the stored words", level_r);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    bank_collision_a :
    assert property (@(posedge i_clk) disable iff (flush)
      bank_rd_en[b] && bank_wr_en[b] |-> bank_rd_addr[b] != bank_wr_addr)
    else $error("bank %0d read and written at one row", b);
  end
`endif
  // verilog_format: on

endmodule
