// Unit testbench of the monitor counters against a 64-bit reference.
module tb_msn_perf_mon;
  import msn_pkg::*;

  localparam int RANDOM_CYCLES = 20000;
  localparam int CARRY_CYCLES = 200000;  // three wraps of the low half at 0xFFFF per cycle
  localparam int WRAP_CYCLES = 2000;
  localparam longint unsigned WRAP_DISTANCE_MAX = 64'h0000_0000_0004_0000;
  localparam int WATCHDOG_CYCLES = 500000;
  localparam int SNAPSHOT_LATENCY = 2;

  logic                              clk;
  logic                              rst_n;
  logic [CNT_NUM-1:0][CNT_ADD_W-1:0] cnt_add;
  logic                              snapshot;
  logic [CNT_NUM-1:0][    CNT_W-1:0] snapshot_out;

  // REFERENCE
  logic [CNT_NUM-1:0][    CNT_W-1:0] ref_count;
  logic [CNT_NUM-1:0][    CNT_W-1:0] ref_pipe                             [SNAPSHOT_LATENCY];
  int                                cycle;
  int                                checks;
  int                                wraps;
  logic [CNT_NUM-1:0]                full_wrapped;  // counter passed 2^64
  int                                increment_snapshots;

  msn_perf_mon u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cnt_add (cnt_add),
      .i_snapshot(snapshot),
      .o_snapshot(snapshot_out)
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

  // Reference counts and the snapshot expected after the pipeline.
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
      for (int s = 0; s < SNAPSHOT_LATENCY; s++) begin
        ref_pipe[s] <= '0;
      end
    end else begin
      for (int i = 0; i < CNT_NUM; i++) begin
        ref_count[i] <= ref_count[i] + CNT_W'(cnt_add[i]);
        if (ref_count[i][31:0] > ~32'(cnt_add[i])) begin
          wraps <= wraps + 1;
        end
        if (ref_count[i] > ~CNT_W'(cnt_add[i])) begin
          full_wrapped[i] <= 1'b1;
        end
      end
      ref_pipe[0] <= snapshot ? ref_count : ref_pipe[0];
      for (int s = 1; s < SNAPSHOT_LATENCY; s++) begin
        ref_pipe[s] <= ref_pipe[s-1];
      end
      if (snapshot && (cnt_add != '0)) begin
        increment_snapshots <= increment_snapshots + 1;
      end
    end
  end

  // CHECK
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < CNT_NUM; i++) begin
        if (snapshot_out[i] !== ref_pipe[SNAPSHOT_LATENCY-1][i]) begin
          $fatal(1, "cycle %0d counter %0d snapshot %h expected %h", cycle, i, snapshot_out[i],
                 ref_pipe[SNAPSHOT_LATENCY-1][i]);
        end
      end
      checks <= checks + 1;
    end
  end

  // STIMULUS
  function automatic logic [CNT_ADD_W-1:0] random_add();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) return '0;
    if (pick < 80) return CNT_ADD_W'($urandom_range(15));
    if (pick < 95) return CNT_ADD_W'($urandom);
    return '1;
  endfunction

  task automatic drive_random(int cycles, int snapshot_percent);
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < CNT_NUM; i++) begin
        cnt_add[i] = random_add();
      end
      snapshot = $urandom_range(99) < snapshot_percent;
    end
  endtask

  task automatic drive_carry(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < CNT_NUM; i++) begin
        cnt_add[i] = ($urandom_range(15) == 0) ? CNT_ADD_W'($urandom) : '1;
      end
      snapshot = $urandom_range(3) == 0;
    end
  endtask

  // The counters have no preset, so the two halves are forced just below 2^64 while nothing is
  // added, and the reference takes the same values. The unit's own check that no increment is
  // lost would see the jump, so assertions are off for those cycles.
  task automatic load_near_wrap();
    logic [CNT_NUM-1:0][CNT_W/2-1:0] low;
    logic [CNT_NUM-1:0][CNT_W/2-1:0] high;
    logic [CNT_W-1:0] value;
    @(negedge clk);
    cnt_add  = '0;
    snapshot = 1'b0;
    repeat (SNAPSHOT_LATENCY + 2) @(negedge clk);
    for (int i = 0; i < CNT_NUM; i++) begin
      value        = ~CNT_W'(0) - CNT_W'($urandom_range(int'(WRAP_DISTANCE_MAX)));
      low[i]       = value[CNT_W/2-1:0];
      high[i]      = value[CNT_W-1:CNT_W/2];
      ref_count[i] = value;
    end
    $assertoff;
    force u_dut.low_r = low;
    force u_dut.high_r = high;
    @(negedge clk);
    release u_dut.low_r;
    release u_dut.high_r;
    repeat (2) @(negedge clk);
    $asserton;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      for (int i = 0; i < CNT_NUM; i++) begin
        cnt_add[i] = CNT_ADD_W'($urandom);
      end
      snapshot = 1'(($urandom));
      @(negedge clk);
    end
    rst_n = 1'b1;
    cnt_add = '0;
    snapshot = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    wraps = 0;
    full_wrapped = '0;
    increment_snapshots = 0;
    rst_n = 1'b0;
    cnt_add = '0;
    snapshot = 1'b0;

    apply_reset(4);

    // Snapshot right after reset reads zero.
    @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;

    // Snapshot in the cycle of an increment holds the value before it.
    for (int i = 0; i < CNT_NUM; i++) begin
      cnt_add[i] = CNT_ADD_W'(i + 1);
    end
    @(negedge clk);
    for (int i = 0; i < CNT_NUM; i++) begin
      cnt_add[i] = CNT_ADD_W'(100 + i);
    end
    snapshot = 1'b1;
    @(negedge clk);
    cnt_add  = '0;
    snapshot = 1'b0;
    repeat (SNAPSHOT_LATENCY) @(negedge clk);
    for (int i = 0; i < CNT_NUM; i++) begin
      if (snapshot_out[i] != CNT_W'(i + 1)) begin
        $fatal(1, "snapshot at increment: counter %0d holds %0d", i, snapshot_out[i]);
      end
    end

    drive_random(RANDOM_CYCLES, 10);
    drive_carry(CARRY_CYCLES);
    drive_random(RANDOM_CYCLES / 4, 30);

    // wrap at 2^64
    load_near_wrap();
    drive_random(WRAP_CYCLES, 20);
    if (full_wrapped != '1) begin
      $fatal(1, "counters %b did not wrap at 2^64", ~full_wrapped);
    end

    // Reset in the middle of counting clears counters and snapshots.
    apply_reset(3);
    drive_random(RANDOM_CYCLES / 4, 10);
    @(negedge clk);
    cnt_add  = '0;
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
    repeat (SNAPSHOT_LATENCY + 2) @(negedge clk);

    if (wraps < 2 * CNT_NUM) begin
      $fatal(1, "only %0d wraps of the low half were exercised", wraps);
    end
    if (increment_snapshots < 100) begin
      $fatal(1, "only %0d snapshots met an increment", increment_snapshots);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
