// Random traffic into the receive latency harness at the shipped queue depth.
module tb_msn_fv_rx_latency
  import msn_pkg::*;
#(
    parameter int CYCLES = 100000
);

  localparam int QUEUE = 4;
  localparam int MAX_COUNT = 12;  // payload words of one block in this run
  localparam int MAX_OUTSTANDING = 900;

  logic                 clk;
  logic                 rst_n;
  logic                 srst;
  logic                 out_first;
  logic [LATENCY_W-1:0] out_stamp;
  logic                 block_out;
  logic [   SLOT_W-1:0] block_count;
  logic                 word_out;
  logic                 tag_a;
  logic                 tag_b;
  logic [LATENCY_W-1:0] latency;

  msn_fv_rx_latency #(
      .QUEUE(QUEUE)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_out_first  (out_first),
      .i_out_stamp  (out_stamp),
      .i_block_out  (block_out),
      .i_block_count(block_count),
      .i_word_out   (word_out),
      .i_tag_a      (tag_a),
      .i_tag_b      (tag_b),
      .o_latency    (latency)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int rand_below(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  // STATISTICS
  int count_blocks;
  int count_empty;
  int count_a;
  int count_b;
  int count_full;
  int count_flushes;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (u_harness.a_read_r) count_a++;
      if (u_harness.b_read_r) count_b++;
      if (u_harness.push) count_blocks++;
      if (u_harness.parsed_r && block_count == '0) count_empty++;
      if (u_harness.parsed_r && int'(u_harness.count_r) == QUEUE) count_full++;
    end
  end

  // TEST
  // A block is parsed with words only while a queue entry is free, and otherwise with no payload.
  initial begin
    int   word_bias;
    int   block_bias;
    logic room;
    count_blocks = 0;
    count_empty = 0;
    count_a = 0;
    count_b = 0;
    count_full = 0;
    count_flushes = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    out_first = 1'b0;
    out_stamp = '0;
    block_out = 1'b0;
    block_count = '0;
    word_out = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    word_bias = 2;
    block_bias = 8;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = rand_below(4000) != 0;
      srst  = rand_below(2000) == 0;
      if (!rst_n || srst) count_flushes++;

      // word and block rates drift so that the queue runs both empty and full
      if (rand_below(300) == 0) word_bias = 1 + rand_below(8);
      if (rand_below(300) == 0) block_bias = 2 + rand_below(30);
      out_first = rand_below(block_bias) == 0;
      out_stamp = LATENCY_W'($urandom);
      block_out = rand_below(block_bias) == 0;
      tag_a = rand_below(3) == 0;
      tag_b = rand_below(2) == 0;
      word_out = u_harness.outstanding_r != '0 && rand_below(10) < word_bias;
      room = int'(u_harness.count_r) < QUEUE && int'(u_harness.outstanding_r) < MAX_OUTSTANDING;
      block_count = '0;
      if (u_harness.parsed_r && room && rand_below(8) != 0)
        block_count = SLOT_W'(1 + rand_below(MAX_COUNT));
    end

    @(negedge clk);
    rst_n = 1'b1;
    srst = 1'b0;
    block_out = 1'b0;
    block_count = '0;
    while (u_harness.outstanding_r != '0) begin
      word_out = 1'b1;
      @(negedge clk);
    end
    word_out = 1'b0;
    repeat (2) @(posedge clk);

    $display("latency queue: %0d blocks, %0d without words, %0d parsed while the queue was full",
             count_blocks, count_empty, count_full);
    $display("latency queue: %0d A and %0d B reads, %0d flushes", count_a, count_b, count_flushes);
    if (count_a < 200 || count_b < 200 || count_full < 50 || count_flushes < 5) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
