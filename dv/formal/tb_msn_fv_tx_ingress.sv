// Random client traffic and pops into the transmit ingress harness.
module tb_msn_fv_tx_ingress
  import msn_pkg::*;
#(
    parameter int CYCLES = 40000
);

  logic                                  clk;
  logic                                  rst_n;
  logic                                  srst;
  logic [    CLIENT_W-1:0]               tdata;
  logic                                  tvalid;
  logic [             1:0]               pop;
  logic                                  tag_a;
  logic                                  tag_b;
  logic                                  tready;
  logic [FIFO_LEVEL_W-1:0]               level;
  logic [             1:0]               head_valid;
  logic [             1:0][CLIENT_W-1:0] head_data;

  msn_fv_tx_ingress u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_srst      (srst),
      .i_tx_tdata  (tdata),
      .i_tx_tvalid (tvalid),
      .i_pop       (pop),
      .i_tag_a     (tag_a),
      .i_tag_b     (tag_b),
      .o_tx_tready (tready),
      .o_level     (level),
      .o_head_valid(head_valid),
      .o_head_data (head_data)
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
  int count_both;  // A and B popped in one cycle
  int count_held_off;  // cycles with a word offered and not taken
  int count_flushes;
  int max_level;

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (u_harness.a_out) count_a++;
      if (u_harness.b_out) count_b++;
      if (u_harness.a_out && u_harness.b_out) count_both++;
      if (tvalid && !tready) count_held_off++;
      if (u_harness.accept) count_words++;
      if (int'(level) > max_level) max_level = int'(level);
    end
  end

  // A word offered and not taken at a clock edge must stay on the bus.
  logic waiting_r;

  always @(posedge clk) waiting_r <= tvalid && !tready;

  // TEST
  // The pop rate drifts, so that the unit runs empty, steady and full.
  initial begin
    int pop_rate;
    int send_rate;
    count_words = 0;
    count_a = 0;
    count_b = 0;
    count_both = 0;
    count_held_off = 0;
    count_flushes = 0;
    max_level = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    pop = '0;
    tag_a = 1'b0;
    tag_b = 1'b0;
    pop_rate = 4;
    send_rate = 4;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (!waiting_r) begin
        tvalid = rand_below(8) < send_rate;
        tdata  = random_word();
      end

      rst_n = rand_below(6000) != 0;
      srst  = rand_below(3000) == 0;
      if (!rst_n || srst) count_flushes++;

      if (rand_below(400) == 0) pop_rate = rand_below(9);
      if (rand_below(400) == 0) send_rate = 2 + rand_below(7);
      pop = '0;
      if (head_valid[0] && rand_below(8) < pop_rate) pop = 2'd1;
      if (head_valid[1] && pop == 2'd1 && rand_below(8) < pop_rate) pop = 2'd2;

      tag_a = rand_below(4) == 0;
      tag_b = rand_below(3) == 0;
    end

    // the last word offered is taken before the bus goes idle
    do begin
      @(negedge clk);
      pop = 2'(head_valid[0]);
    end while (waiting_r);
    tvalid = 1'b0;
    pop = '0;
    repeat (5) @(posedge clk);

    $display("tx ingress: %0d words, level up to %0d, %0d cycles held off, %0d flushes",
             count_words, max_level, count_held_off, count_flushes);
    $display("tx ingress: %0d A and %0d B exits, %0d in one cycle", count_a, count_b, count_both);
    if (count_a < 100 || count_b < 100 || count_both < 10 || count_held_off < 100
        || count_flushes < 5) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
