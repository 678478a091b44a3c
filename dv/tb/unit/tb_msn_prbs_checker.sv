// Unit testbench of the PRBS31 checker against a bit-serial reference.
module tb_msn_prbs_checker;
  import msn_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RELOAD_WORDS = 64;
  localparam int COUNT_LATENCY = 5;  // cycles from a word on the port to its count
  localparam int LOCK_LATENCY = 3;  // cycles from a word, a soft reset or a disable to the lock
  localparam int DRAIN_CYCLES = 12;

  logic                 clk;
  logic                 rst_n;
  logic                 srst;
  logic                 enable;
  logic                 valid;
  logic [ CLIENT_W-1:0] word;
  logic [CNT_ADD_W-1:0] err_add;
  logic                 error;
  logic                 lock;
  logic                 lock_loss;

  msn_prbs_checker u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_srst     (srst),
      .i_enable   (enable),
      .i_valid    (valid),
      .i_word     (word),
      .o_err_add  (err_add),
      .o_error    (error),
      .o_lock     (lock),
      .o_lock_loss(lock_loss)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // TRANSMIT SEQUENCE
  // Bit-serial q_n = q_(n-31) XOR q_(n-28), history bit k holds q_(n-31+k).
  logic [PRBS_LEN-1:0] tx_history;

  function automatic logic [CLIENT_W-1:0] tx_next_word();
    logic [CLIENT_W-1:0] bits;
    logic                q;
    for (int b = 0; b < CLIENT_W; b++) begin
      q = tx_history[0] ^ tx_history[PRBS_LEN-PRBS_TAP];
      bits[b] = q;
      tx_history = {q, tx_history[PRBS_LEN-1:1]};
    end
    return bits;
  endfunction

  // REFERENCE CHECKER
  logic   [PRBS_LEN-1:0] ref_history;
  logic                  ref_loading;
  int                    ref_run;
  logic                  ref_lock;
  longint                ref_total;
  longint                dut_total;
  int                    ref_losses;
  int                    dut_losses;
  int                    ref_locks;

  // Expected events with the cycle of the word that caused them
  typedef struct {
    int cycle;
    int value;
  } event_t;

  event_t count_queue[$];
  event_t lock_queue [$];
  event_t loss_queue [$];

  function automatic void ref_clear();
    if (ref_lock) begin
      lock_queue.push_back('{cycle: cycle, value: 0});
    end
    ref_loading = 1'b1;
    ref_run = 0;
    ref_lock = 1'b0;
  endfunction

  function automatic void ref_word(logic [CLIENT_W-1:0] bits);
    int   errors;
    logic q;
    if (ref_loading) begin
      ref_history = bits[CLIENT_W-1-:PRBS_LEN];
      ref_loading = 1'b0;
      return;
    end
    errors = 0;
    for (int b = 0; b < CLIENT_W; b++) begin
      q = ref_history[0] ^ ref_history[PRBS_LEN-PRBS_TAP];
      if (q != bits[b]) errors++;
      ref_history = {q, ref_history[PRBS_LEN-1:1]};
    end
    ref_total += longint'(errors);
    if (errors != 0) begin
      count_queue.push_back('{cycle: cycle, value: errors});
    end

    if (errors == 0) begin
      ref_run = 0;
      if (!ref_lock) begin
        lock_queue.push_back('{cycle: cycle, value: 1});
        ref_locks++;
      end
      ref_lock = 1'b1;
    end else if (ref_run == RELOAD_WORDS - 1) begin
      ref_run = 0;
      ref_loading = 1'b1;
      if (ref_lock) begin
        lock_queue.push_back('{cycle: cycle, value: 0});
        loss_queue.push_back('{cycle: cycle, value: 1});
        ref_losses++;
      end
      ref_lock = 1'b0;
    end else begin
      ref_run++;
    end
  endfunction

  // OUTPUT CHECK
  logic dut_lock_seen;
  logic rst_n_sampled;

  always @(posedge clk) rst_n_sampled <= rst_n;

  task automatic expect_event(ref event_t queue[$], input int value, input int latency,
                              input string what);
    event_t item;
    if (queue.size() == 0) begin
      $fatal(1, "cycle %0d unexpected %s %0d", cycle, what, value);
    end
    item = queue.pop_front();
    if (item.value != value) begin
      $fatal(1, "cycle %0d %s %0d expected %0d (word of cycle %0d)", cycle, what, value,
             item.value, item.cycle);
    end
    if (cycle - item.cycle != latency) begin
      $fatal(1, "cycle %0d %s of cycle %0d after %0d cycles", cycle, what, item.cycle,
             cycle - item.cycle);
    end
  endtask

  task automatic expect_overdue(ref event_t queue[$], input int latency, input string what);
    if ((queue.size() != 0) && (cycle - queue[0].cycle >= latency)) begin
      $fatal(1, "cycle %0d %s of the word of cycle %0d missing", cycle, what, queue[0].cycle);
    end
  endtask

  always @(negedge clk) begin
    if (cycle == 0) begin
      dut_lock_seen <= 1'b0;
    end else if (!rst_n_sampled) begin
      if ((err_add != '0) || error || lock || lock_loss) begin
        $fatal(1, "cycle %0d outputs active in reset", cycle);
      end
      dut_lock_seen <= 1'b0;
    end else begin
      if (error != (err_add != '0)) begin
        $fatal(1, "cycle %0d error flag %0b with count %0d", cycle, error, err_add);
      end
      if (err_add != '0) begin
        expect_event(count_queue, int'(err_add), COUNT_LATENCY, "error count");
        dut_total += longint'(err_add);
      end
      if (lock != dut_lock_seen) begin
        expect_event(lock_queue, int'(lock), LOCK_LATENCY, "lock");
        dut_lock_seen <= lock;
      end
      if (lock_loss) begin
        expect_event(loss_queue, 1, LOCK_LATENCY, "loss of lock");
        dut_losses++;
      end
      expect_overdue(count_queue, COUNT_LATENCY, "error count");
      expect_overdue(lock_queue, LOCK_LATENCY, "lock");
      expect_overdue(loss_queue, LOCK_LATENCY, "loss of lock");
    end
  end

  // STIMULUS
  int seed;
  int gap_percent;

  // Offer one word after a random gap. The reference sees it when the checker takes it.
  task automatic send(input logic [CLIENT_W-1:0] bits);
    while (($urandom % 100) < gap_percent) begin
      valid = 1'b0;
      word  = {CLIENT_W / 32{$urandom}};
      @(negedge clk);
    end
    valid = 1'b1;
    word  = bits;
    if (rst_n && enable && !srst) begin
      ref_word(bits);
    end
    @(negedge clk);
    valid = 1'b0;
  endtask

  function automatic logic [CLIENT_W-1:0] random_errors(int count);
    logic [CLIENT_W-1:0] mask;
    int                  placed;
    int                  position;
    mask   = '0;
    placed = 0;
    while (placed < count) begin
      position = $urandom % CLIENT_W;
      if (!mask[position]) begin
        mask[position] = 1'b1;
        placed++;
      end
    end
    return mask;
  endfunction

  task automatic send_clean(int words);
    repeat (words) send(tx_next_word());
  endtask

  task automatic send_with_errors(int words, int per_word_max);
    repeat (words) send(tx_next_word() ^ random_errors(1 + ($urandom % per_word_max)));
  endtask

  // A burst of consecutive bit errors that may run over word boundaries
  task automatic send_burst(int length);
    logic [CLIENT_W-1:0] bits;
    int                  start;
    int                  left;
    start = $urandom % CLIENT_W;
    left  = length;
    while (left > 0) begin
      bits = tx_next_word();
      for (int b = start; (b < CLIENT_W) && (left > 0); b++) begin
        bits[b] = !bits[b];
        left--;
      end
      start = 0;
      send(bits);
    end
  endtask

  task automatic settle();
    valid = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    // Counts and losses of words still in the pipeline are lost with the reset.
    rst_n = 1'b0;
    @(negedge clk);
    foreach (count_queue[i]) begin
      if (cycle - count_queue[i].cycle > COUNT_LATENCY) begin
        $fatal(1, "count of the word of cycle %0d missing at reset", count_queue[i].cycle);
      end
      ref_total -= longint'(count_queue[i].value);
    end
    count_queue.delete();
    lock_queue.delete();
    ref_losses -= loss_queue.size();
    loss_queue.delete();
    ref_loading = 1'b1;
    ref_run = 0;
    ref_lock = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic apply_soft_reset(int cycles);
    srst = 1'b1;
    ref_clear();
    repeat (cycles) begin
      // Words offered in soft reset must be ignored.
      valid = 1'($urandom_range(1, 0));
      word  = {CLIENT_W / 32{$urandom}};
      @(negedge clk);
    end
    srst  = 1'b0;
    valid = 1'b0;
  endtask

  task automatic set_enable(logic value);
    enable = value;
    if (!value) ref_clear();
  endtask

  task automatic expect_lock(logic value, string where);
    settle();
    if (lock !== value) begin
      $fatal(1, "%s: lock %0b expected %0b", where, lock, value);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    tx_history = '1;
    ref_history = '0;
    ref_loading = 1'b1;
    ref_run = 0;
    ref_lock = 1'b0;
    ref_total = 0;
    dut_total = 0;
    ref_losses = 0;
    dut_losses = 0;
    ref_locks = 0;
    gap_percent = 30;
    rst_n = 1'b0;
    srst = 1'b0;
    enable = 1'b1;
    valid = 1'b0;
    word = '0;
    repeat (4) @(negedge clk);

    // FIRST WORD AFTER RESET, CLEAN SEQUENCE
    rst_n = 1'b1;
    gap_percent = 0;
    send_clean(40);
    gap_percent = 30;
    send_clean(200);
    expect_lock(1'b1, "clean sequence");
    if (ref_total != 0 || dut_total != 0) $fatal(1, "errors counted on a clean sequence");

    // SINGLE BIT ERRORS
    repeat (100) begin
      if (($urandom % 4) == 0) send(tx_next_word() ^ random_errors(1));
      else send(tx_next_word());
    end

    // BURSTS
    for (int length = 1; length < 2200; length = length * 3 + 1) begin
      send_burst(length);
      send_clean(1 + $urandom % 3);
    end
    gap_percent = 0;
    send_burst(700);
    send_clean(3);
    gap_percent = 30;

    // SEVERAL ERRORS PER WORD, ALL BITS IN ONE WORD
    send_with_errors(40, 60);
    send(~tx_next_word());
    send_clean(4);
    expect_lock(1'b1, "after errors");

    // NO RELOAD AFTER 63 ERRORED WORDS
    send_with_errors(RELOAD_WORDS - 1, 3);
    send_clean(2);
    send_with_errors(RELOAD_WORDS - 1, 3);
    send_clean(2);
    expect_lock(1'b1, "63 errored words");
    if (ref_losses != 0) $fatal(1, "reload before 64 errored words");

    // LOSS AFTER 64 ERRORED WORDS AND RELOCK
    // The word after the 64th is the load word and the next one is checked. Once back to
    // back, where the reload meets the next word in the pipeline, and once with gaps.
    gap_percent = 0;
    send_with_errors(RELOAD_WORDS, 3);
    send_clean(1);
    send_with_errors(1, 3);
    send_clean(5);
    gap_percent = 30;
    send_with_errors(RELOAD_WORDS, 3);
    send_clean(1);
    send_with_errors(1, 3);
    send_clean(5);
    expect_lock(1'b1, "relock after loss");

    // SLIPPED STREAM, BACK TO BACK THEN WITH GAPS
    gap_percent = 0;
    void'(tx_next_word());
    send_clean(RELOAD_WORDS + 8);
    gap_percent = 50;
    repeat (3) void'(tx_next_word());
    send_clean(RELOAD_WORDS + 8);
    expect_lock(1'b1, "relock after slip");
    gap_percent = 30;

    // LOAD WORD WITH AN ERROR
    set_enable(1'b0);
    send_clean(3);
    set_enable(1'b1);
    send(tx_next_word() ^ (CLIENT_W'(1) << (CLIENT_W - 1 - $urandom % PRBS_LEN)));
    send_clean(RELOAD_WORDS + 10);
    expect_lock(1'b1, "relock after a bad load");

    // RESET IN THE MIDDLE AND THE FIRST WORD AFTER IT
    gap_percent = 10;
    send_with_errors(10, 5);
    apply_reset(3);
    gap_percent = 0;
    send_clean(3);
    send_with_errors(3, 4);
    gap_percent = 30;
    send_clean(20);
    expect_lock(1'b1, "after reset");

    // ONE-CYCLE RESETS, IN ERRORS AND IN A LOSS OF LOCK
    gap_percent = 0;
    send_with_errors(10, 5);
    apply_reset(1);
    send_clean(RELOAD_WORDS + 8);
    send_with_errors(RELOAD_WORDS, 3);
    apply_reset(1);
    send_clean(3);
    send_with_errors(3, 4);
    gap_percent = 30;
    send_clean(20);
    expect_lock(1'b1, "after one-cycle resets");

    // SOFT RESET IN THE MIDDLE
    gap_percent = 0;
    send_with_errors(5, 10);
    apply_soft_reset(4);
    send_clean(2);
    send_with_errors(4, 8);
    send_clean(2);
    apply_soft_reset(1);
    send_clean(10);
    expect_lock(1'b1, "after soft reset");

    // ENABLE CLEARED AND SET IN TRAFFIC
    gap_percent = 20;
    send_with_errors(6, 10);
    set_enable(1'b0);
    send_with_errors(6, 10);
    set_enable(1'b1);
    send_clean(10);
    set_enable(1'b0);
    expect_lock(1'b0, "disabled");
    set_enable(1'b1);
    send_clean(5);

    // RANDOM MIX
    repeat (3000) begin
      gap_percent = ($urandom % 4) * 20;
      case ($urandom % 128)
        0: apply_soft_reset(1 + $urandom % 3);
        1: begin
          set_enable(1'b0);
          send_clean(1 + $urandom % 3);
          set_enable(1'b1);
        end
        2: send_with_errors(RELOAD_WORDS + $urandom % 3 - 1, 4);
        3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16: send_with_errors(1, 20);
        17, 18, 19, 20, 21, 22, 23, 24: send_burst(1 + $urandom % 300);
        default: send_clean(1);
      endcase
    end

    settle();
    if (count_queue.size() != 0 || lock_queue.size() != 0 || loss_queue.size() != 0) begin
      $fatal(1, "events left: %0d counts, %0d lock, %0d losses", count_queue.size(),
             lock_queue.size(), loss_queue.size());
    end
    if (dut_total != ref_total) $fatal(1, "total %0d expected %0d", dut_total, ref_total);
    if (dut_losses != ref_losses) $fatal(1, "losses %0d expected %0d", dut_losses, ref_losses);
    if (ref_losses < 4 || ref_locks < 6) begin
      $fatal(1, "too few lock events: %0d locks, %0d losses", ref_locks, ref_losses);
    end
    $display("%0d cycles, errors %0d, locks %0d, losses %0d", cycle, ref_total, ref_locks,
             ref_losses);
    $display("TEST PASSED");
    $finish;
  end

endmodule
