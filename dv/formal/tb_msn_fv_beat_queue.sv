// Random traffic into the beat queue harness at the width and depth of the transmit beat pipe.
module tb_msn_fv_beat_queue
  import msn_pkg::*;
#(
    parameter int CYCLES = 20000
);

  localparam int WIDTH = $bits(tx_beat_t) + BEAT_W;
  localparam int DEPTH = 5;

  logic             clk;
  logic             rst_n;
  logic             srst;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             ready;
  logic             tag_a;
  logic             tag_b;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  msn_fv_beat_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_srst (srst),
      .i_valid(valid),
      .i_data (data),
      .i_ready(ready),
      .i_tag_a(tag_a),
      .i_tag_b(tag_b),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int rand_below(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  // STATISTICS
  int count_writes;
  int count_a;
  int count_b;
  int count_full;
  int count_flushes;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (u_harness.a_out) count_a++;
      if (u_harness.b_out) count_b++;
      if (valid) count_writes++;
      if (valid && int'(u_harness.count_r) == DEPTH) count_full++;
    end
  end

  // TEST
  initial begin
    int ready_bias;
    count_writes = 0;
    count_a = 0;
    count_b = 0;
    count_full = 0;
    count_flushes = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    valid = 1'b0;
    ready = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    data = '0;
    ready_bias = 2;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = rand_below(3000) != 0;
      srst  = rand_below(1500) == 0;
      if (!rst_n || srst) count_flushes++;

      // the pop rate drifts so that the queue runs both empty and full
      if (rand_below(200) == 0) ready_bias = 1 + rand_below(4);
      ready = rand_below(5) < ready_bias;
      data  = random_word();
      tag_a = rand_below(4) == 0;
      tag_b = rand_below(3) == 0;
      #1;
      valid = rand_below(3) != 0 && (u_harness.pop || int'(u_harness.count_r) < DEPTH);
    end

    @(negedge clk);
    valid = 1'b0;
    ready = 1'b1;
    repeat (DEPTH + 2) @(posedge clk);

    $display("beat queue: %0d writes, %0d into a full queue, %0d A and %0d B exits, %0d flushes",
             count_writes, count_full, count_a, count_b, count_flushes);
    if (count_a < 200 || count_b < 200 || count_full < 50 || count_flushes < 5) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
