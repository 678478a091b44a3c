// Unit testbench of the transmit ingress FIFO against a queue of taken words.
module tb_msn_tx_ingress;
  import msn_pkg::*;

  localparam int DEPTH = 512;
  localparam int FREE_MIN = 8;
  localparam int FULL_LEVEL = DEPTH - FREE_MIN + 1;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  srst;
  logic [    CLIENT_W-1:0]               tdata;
  logic                                  tvalid;
  logic                                  tready;
  logic [FIFO_LEVEL_W-1:0]               level;
  logic [             1:0]               head_valid;
  logic [             1:0][CLIENT_W-1:0] head_data;
  logic [             1:0]               pop;
  logic                                  word_taken;

  // SCOREBOARD
  logic [    CLIENT_W-1:0]               expected                                   [$];
  int                                    level_model;
  int                                    cycle;
  int                                    sequence_number;
  int                                    taken_total;
  int                                    popped_total;
  int                                    flushed_total;
  logic                                  taken_last;
  logic                                  client_hold;  // offered word not yet taken

  // STIMULUS CONTROL
  int                                    valid_percent;
  int                                    pop_weight                                 [3];
  logic                                  check_two_per_cycle;
  int                                    two_pop_cycles;

  msn_tx_ingress u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_srst      (srst),
      .i_tx_tdata  (tdata),
      .i_tx_tvalid (tvalid),
      .o_tx_tready (tready),
      .o_level     (level),
      .o_head_valid(head_valid),
      .o_head_data (head_data),
      .i_pop       (pop),
      .o_word_taken(word_taken)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  function automatic logic [CLIENT_W-1:0] make_word(int number);
    logic [CLIENT_W-1:0] word;
    for (int k = 0; k < CLIENT_W / 32; k++) begin
      word[32*k+:32] = $urandom;
    end
    word[31:0] = 32'(number);
    return word;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    taken_last <= 1'b0;
    if (!rst_n || srst) begin
      flushed_total <= flushed_total + expected.size();
      expected.delete();
      level_model <= 0;
      if (tvalid && tready) begin
        $fatal(1, "word taken during reset");
      end
    end else begin
      if (tvalid && tready) begin
        expected.push_back(tdata);
        taken_total <= taken_total + 1;
        taken_last  <= 1'b1;
        client_hold <= 1'b0;
      end
      for (int k = 0; k < int'(pop); k++) begin
        if (expected.size() == 0) begin
          $fatal(1, "cycle %0d pop from an empty FIFO", cycle);
        end
        if (head_data[k] !== expected[0]) begin
          $fatal(1, "cycle %0d popped word %0d, expected word %0d", cycle, head_data[k][31:0],
                 expected[0][31:0]);
        end
        void'(expected.pop_front());
      end
      popped_total <= popped_total + int'(pop);
      level_model  <= level_model + int'(tvalid && tready) - int'(pop);
    end
  end

  // CHECKS
  always @(negedge clk) begin
    if (rst_n && !srst) begin
      if (int'(level) != level_model) begin
        $fatal(1, "cycle %0d level %0d, expected %0d", cycle, level, level_model);
      end
      if (tready !== (DEPTH - level_model >= FREE_MIN)) begin
        $fatal(1, "cycle %0d tready %b at level %0d", cycle, tready, level_model);
      end
      if (word_taken !== taken_last) begin
        $fatal(1, "cycle %0d word_taken %b, expected %b", cycle, word_taken, taken_last);
      end
      for (int k = 0; k < 2; k++) begin
        if (head_valid[k] && (expected.size() <= k || head_data[k] !== expected[k])) begin
          $fatal(1, "cycle %0d head %0d holds a word out of order", cycle, k);
        end
      end
      if (check_two_per_cycle && (level_model >= 2)) begin
        if (head_valid != 2'b11) begin
          $fatal(1, "cycle %0d only %b heads valid at level %0d", cycle, head_valid, level_model);
        end
        two_pop_cycles <= two_pop_cycles + 1;
      end
    end else if (tready) begin
      $fatal(1, "cycle %0d tready high in reset", cycle);
    end
  end

  // DRIVERS
  function automatic logic [1:0] random_pop();
    int unsigned pick;
    int limit;
    logic [1:0] count;
    limit = int'(head_valid[0]) + int'(head_valid[1]);
    pick  = $urandom_range(pop_weight[0] + pop_weight[1] + pop_weight[2] - 1);
    count = (pick < pop_weight[0]) ? 2'd0 : (pick < pop_weight[0] + pop_weight[1]) ? 2'd1 : 2'd2;
    if (int'(count) > limit) begin
      count = 2'(limit);
    end
    return count;
  endfunction

  // One cycle of client and consumer, driven at the falling edge.
  task automatic step();
    @(negedge clk);
    if (!client_hold) begin
      tvalid = ($urandom_range(99) < valid_percent);
      if (tvalid) begin
        tdata = make_word(sequence_number);
        sequence_number++;
        client_hold = 1'b1;
      end
    end
    pop = (rst_n && !srst) ? random_pop() : 2'd0;
  endtask

  task automatic run(int cycles, int valid_pct, int pop0, int pop1, int pop2);
    valid_percent = valid_pct;
    pop_weight[0] = pop0;
    pop_weight[1] = pop1;
    pop_weight[2] = pop2;
    repeat (cycles) step();
  endtask

  task automatic soft_reset(int cycles);
    @(negedge clk);
    srst = 1'b1;
    pop  = 2'd0;
    if (!client_hold) begin
      tvalid = 1'b0;
    end
    repeat (cycles) begin
      @(negedge clk);
      pop = 2'd0;
    end
    // The client still offers a word, so a beat is taken in the first cycle after release.
    if (!client_hold) begin
      tvalid = 1'b1;
      tdata  = make_word(sequence_number);
      sequence_number++;
      client_hold = 1'b1;
    end
    srst = 1'b0;
    #1;
    if (!tready) begin
      $fatal(1, "tready low in the first cycle after soft reset");
    end
  endtask

  task automatic hard_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    tvalid = 1'b0;
    client_hold = 1'b0;
    pop = 2'd0;
    repeat (cycles) @(negedge clk);
    rst_n  = 1'b1;
    tvalid = 1'b1;
    tdata  = make_word(sequence_number);
    sequence_number++;
    client_hold = 1'b1;
    #1;
    if (!tready) begin
      $fatal(1, "tready low in the first cycle after reset");
    end
  endtask

  // At the top the client takes i_rst_n at the port and the ingress a registered copy, so the
  // client drops its word in the cycle before the ingress reset. The copy is low for exactly one
  // cycle, in which the client offers the next word.
  task automatic port_reset();
    @(negedge clk);
    tvalid = 1'b0;
    client_hold = 1'b0;
    pop = 2'd0;
    @(negedge clk);
    rst_n = 1'b0;
    tvalid = 1'b1;
    tdata = make_word(sequence_number);
    sequence_number++;
    client_hold = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!tready) begin
      $fatal(1, "tready low in the first cycle after a one-cycle reset");
    end
  endtask

  task automatic drain();
    valid_percent = 0;
    pop_weight[0] = 0;
    pop_weight[1] = 1;
    pop_weight[2] = 3;
    while (client_hold) step();
    repeat (20) step();
    while (level_model != 0) step();
    repeat (4) step();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    sequence_number = 0;
    taken_total = 0;
    popped_total = 0;
    flushed_total = 0;
    level_model = 0;
    taken_last = 1'b0;
    client_hold = 1'b0;
    check_two_per_cycle = 1'b0;
    two_pop_cycles = 0;
    rst_n = 1'b0;
    srst = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    pop = 2'd0;
    pop_weight = '{1, 1, 1};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // RANDOM TRAFFIC
    run(3000, 50, 1, 1, 1);
    run(3000, 90, 3, 1, 1);
    run(3000, 100, 1, 2, 2);
    run(3000, 30, 1, 1, 4);

    // FULL AND READY THRESHOLD
    run(2000, 100, 1, 0, 0);
    if (level_model != FULL_LEVEL || tready) begin
      $fatal(1, "FIFO stopped at level %0d, expected %0d", level_model, FULL_LEVEL);
    end
    run(1, 100, 0, 1, 0);
    run(1, 100, 1, 0, 0);
    if (!tready) begin
      $fatal(1, "tready stayed low after a pop from full");
    end
    run(50, 100, 1, 0, 0);

    // TWO WORDS PER CYCLE
    check_two_per_cycle = 1'b1;
    run(300, 0, 0, 0, 1);
    check_two_per_cycle = 1'b0;
    if (two_pop_cycles < FULL_LEVEL / 2 - 1) begin
      $fatal(1, "two heads valid in only %0d cycles", two_pop_cycles);
    end
    run(600, 100, 1, 0, 0);
    check_two_per_cycle = 1'b1;
    run(400, 100, 0, 0, 1);
    check_two_per_cycle = 1'b0;

    // SOFT RESET UNDER TRAFFIC
    for (int r = 0; r < 6; r++) begin
      run(200 + $urandom_range(400), 80, 1, 1, 1);
      soft_reset(1 + $urandom_range(5));
      run(200, 60, 1, 1, 1);
    end
    run(700, 100, 1, 0, 0);
    soft_reset(3);
    run(500, 70, 1, 1, 2);

    // RESET UNDER TRAFFIC
    run(500, 90, 2, 1, 1);
    hard_reset(3);
    run(1000, 80, 1, 1, 1);

    // ONE-CYCLE RESET UNDER TRAFFIC
    // The first port reset comes with the FIFO full and a word waiting.
    run(2000, 100, 1, 0, 0);
    port_reset();
    for (int r = 0; r < 4; r++) begin
      run(100 + $urandom_range(400), 90, 2, 1, 1);
      port_reset();
    end
    run(300, 90, 2, 1, 1);
    hard_reset(1);
    run(500, 80, 1, 1, 1);

    drain();
    if (taken_total != popped_total + flushed_total) begin
      $fatal(1, "%0d words taken, %0d popped and %0d flushed", taken_total, popped_total,
             flushed_total);
    end
    if (flushed_total == 0) begin
      $fatal(1, "no reset met a stored word");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
