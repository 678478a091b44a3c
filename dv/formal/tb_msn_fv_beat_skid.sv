// Random traffic into the beat slice harness at the width of the transmit beats.
module tb_msn_fv_beat_skid
  import msn_pkg::*;
#(
    parameter int CYCLES = 20000
);

  localparam int WIDTH = $bits(tx_beat_t) + BEAT_W;

  logic             clk;
  logic             rst_n;
  logic             srst;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             ready;
  logic             tag_a;
  logic             tag_b;
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  msn_fv_beat_skid #(
      .WIDTH(WIDTH)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_srst (srst),
      .i_valid(valid),
      .i_data (data),
      .i_ready(ready),
      .i_tag_a(tag_a),
      .i_tag_b(tag_b),
      .o_ready(in_ready),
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

  // SENDER HOLD
  // The slice asserts that a beat offered and not taken is offered again unchanged.
  logic stalled;

  always @(posedge clk) stalled <= valid && !in_ready && rst_n && !srst;

  // STATISTICS
  int count_taken;
  int count_a;
  int count_b;
  int count_full;
  int count_through;
  int count_flushes;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (u_harness.a_out) count_a++;
      if (u_harness.b_out) count_b++;
      if (u_harness.accept) count_taken++;
      if (valid && !in_ready) count_full++;
      if (u_harness.accept && u_harness.pop && u_harness.count_r == 2'd1) count_through++;
    end
  end

  // TEST
  initial begin
    int ready_bias;
    int valid_bias;
    count_taken = 0;
    count_a = 0;
    count_b = 0;
    count_full = 0;
    count_through = 0;
    count_flushes = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    valid = 1'b0;
    ready = 1'b0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    data = '0;
    ready_bias = 2;
    valid_bias = 2;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = rand_below(3000) != 0;
      srst  = rand_below(1500) == 0;
      if (!rst_n || srst) count_flushes++;

      // both rates drift, from a sink that is always ready to one that stalls the slice full
      if (rand_below(200) == 0) ready_bias = 1 + rand_below(5);
      if (rand_below(200) == 0) valid_bias = 1 + rand_below(4);
      ready = rand_below(5) < ready_bias;
      tag_a = rand_below(4) == 0;
      tag_b = rand_below(3) == 0;
      if (!stalled) begin
        valid = rand_below(4) < valid_bias;
        data  = random_word();
      end
    end

    // drain with the sink ready, keeping a stalled beat until it is taken
    for (int cycle = 0; cycle < 4; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      srst  = 1'b0;
      ready = 1'b1;
      if (!stalled) valid = 1'b0;
    end
    @(posedge clk);

    $display("beat slice: %0d beats taken, %0d offered to a full slice, %0d through a busy slice",
             count_taken, count_full, count_through);
    $display("beat slice: %0d A and %0d B exits, %0d flushes", count_a, count_b, count_flushes);
    if (u_harness.count_r != '0) begin
      $display("TEST FAILED: %0d beats left in the slice", u_harness.count_r);
      $fatal(1);
    end
    if (count_a < 200 || count_b < 200 || count_full < 50 || count_through < 50
        || count_flushes < 5) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
