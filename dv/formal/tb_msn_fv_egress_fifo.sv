// Random traffic into the egress FIFO harness at the depth of the receive egress.
module tb_msn_fv_egress_fifo
  import msn_pkg::*;
#(
    parameter int CYCLES = 20000
);

  localparam int DEPTH = 256;
  localparam int WORDS = 2;
  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  logic                              clk;
  logic                              rst_n;
  logic                              srst;
  logic [   WORDS-1:0]               write;
  logic [   WORDS-1:0][CLIENT_W-1:0] word;
  logic                              tuser;
  logic                              tag_a;
  logic                              tag_a_lane;
  logic                              tag_b;
  logic                              tag_b_lane;
  logic                              out_valid;
  logic [CLIENT_W-1:0]               out_data;
  logic                              out_tuser;
  logic [ LEVEL_W-1:0]               level;

  msn_fv_egress_fifo #(
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_srst      (srst),
      .i_write     (write),
      .i_word      (word),
      .i_tuser     (tuser),
      .i_tag_a     (tag_a),
      .i_tag_a_lane(tag_a_lane),
      .i_tag_b     (tag_b),
      .i_tag_b_lane(tag_b_lane),
      .o_valid     (out_valid),
      .o_data      (out_data),
      .o_tuser     (out_tuser),
      .o_level     (level)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int rand_below(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic logic [CLIENT_W-1:0] random_word();
    logic [CLIENT_W-1:0] value;
    for (int i = 0; i < CLIENT_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // STATISTICS
  int count_words;
  int count_a;
  int count_b;
  int count_same_cycle;  // B on lane 1 of the cycle that wrote A
  int count_high;  // writes with the FIFO within two words of full
  int count_flushes;
  int max_level;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (u_harness.a_out) count_a++;
      if (u_harness.b_out) count_b++;
      if (u_harness.tag_a && u_harness.tag_b) count_same_cycle++;
      if (write != '0 && int'(level) + 2 >= DEPTH) count_high++;
      count_words += int'(u_harness.write_count);
      if (int'(level) > max_level) max_level = int'(level);
    end
  end

  // TEST
  // The write rate drifts between bursts of two words a cycle, which fill the FIFO, and a trickle,
  // which drains it.
  initial begin
    int rate;
    count_words = 0;
    count_a = 0;
    count_b = 0;
    count_same_cycle = 0;
    count_high = 0;
    count_flushes = 0;
    max_level = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    write = '0;
    word = '0;
    tuser = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    tag_a_lane = 1'b0;
    tag_b_lane = 1'b0;
    rate = 2;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = rand_below(3000) != 0;
      srst  = rand_below(1500) == 0;
      if (!rst_n || srst) count_flushes++;

      if (rand_below(300) == 0) rate = rand_below(5);
      for (int w = 0; w < WORDS; w++) begin
        write[w] = rand_below(4) < rate;
        word[w]  = random_word();
      end
      tuser = rand_below(8) == 0;
      if (int'(level) + int'(write[0]) + int'(write[1]) > DEPTH) write = '0;

      tag_a = rand_below(4) == 0;
      tag_a_lane = rand_below(2) == 0;
      tag_b = rand_below(3) == 0;
      tag_b_lane = rand_below(2) == 0;
    end

    @(negedge clk);
    write = '0;
    repeat (DEPTH + 4) @(posedge clk);

    $display("egress FIFO: %0d words, %0d near full, level up to %0d, %0d A and %0d B exits",
             count_words, count_high, max_level, count_a, count_b);
    $display("egress FIFO: %0d B tags on the cycle of A, %0d flushes", count_same_cycle,
             count_flushes);
    if (count_a < 100 || count_b < 100 || count_same_cycle < 10 || count_high < 50
        || count_flushes < 5) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
