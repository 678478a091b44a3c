// Unit testbench of the Chase-Pyndiah engine against vectors from the model.
module tb_msn_sd_engine;
  import msn_pkg::*;
  import msn_sd_pkg::*;

  localparam int MAX_CYCLES = 100_000;
  localparam int DRAIN_TIMEOUT = 1_000;
  localparam int MIN_LINES = 1_000;
  localparam int SAMPLES_W = SD_N * SD_SAMPLE_W;
  localparam int EXT_LINE_W = SD_N * SD_SOFT_W;

  typedef struct {
    int               index;
    sd_half_t         half;
    sd_line_samples_t samples;
    sd_line_soft_t    ext;
    sd_line_soft_t    want_ext;       // expected output
    logic [SD_N-1:0]  want_decision;
  } line_item_t;

  logic                        clk;
  logic                        rst_n;
  logic                        in_valid;
  sd_half_t                    in_half;
  sd_line_samples_t            in_samples;
  sd_line_soft_t               in_ext;
  logic                        out_valid;
  sd_line_soft_t               out_ext;
  logic             [SD_N-1:0] out_decision;

  msn_sd_engine dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_half    (in_half),
      .i_samples (in_samples),
      .i_ext     (in_ext),
      .o_valid   (out_valid),
      .o_ext     (out_ext),
      .o_decision(out_decision)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TEST STATE
  int         cycle;
  int         seed;
  int         valid_pct;
  int         lines_checked;
  int         lines_resent;
  int         errors;
  int         latency_errors;
  line_item_t vectors        [$];
  line_item_t send_q         [$];
  line_item_t flight_q       [$];
  int         sent_cycle_q   [$];

  // MODEL VECTORS
  task automatic read_vectors(string path);
    int fd;
    string text;
    line_item_t item;
    logic [3:0] half;
    logic [SAMPLES_W-1:0] samples;
    logic [EXT_LINE_W-1:0] ext;
    logic [EXT_LINE_W-1:0] want_ext;
    logic [SD_N-1:0] want_decision;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() < SD_N / 4) continue;
      if ($sscanf(text, "%h %h %h %h %h", half, samples, ext, want_ext, want_decision) != 5) begin
        $fatal(1, "bad line %0d in %s", vectors.size(), path);
      end
      item.index         = vectors.size();
      item.half          = SD_HALF_W'(half);
      item.samples       = samples;
      item.ext           = ext;
      item.want_ext      = want_ext;
      item.want_decision = want_decision;
      vectors.push_back(item);
    end
    $fclose(fd);
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DRIVER
  // A line offered while the engine is in reset is lost, so it goes back to the head of the queue.
  // Gaps carry random data to show that the engine ignores it.
  line_item_t current;

  always @(posedge clk) begin
    if (in_valid) begin
      if (rst_n) begin
        flight_q.push_back(current);
        sent_cycle_q.push_back(cycle);
      end else begin
        send_q.push_front(current);
      end
    end
    if (!rst_n) begin
      while (flight_q.size() > 0) begin
        send_q.push_front(flight_q.pop_back());
        void'(sent_cycle_q.pop_back());
        lines_resent++;
      end
    end
    if (send_q.size() > 0 && $urandom_range(99) < valid_pct) begin
      current = send_q.pop_front();
      in_valid   <= 1'b1;
      in_half    <= current.half;
      in_samples <= current.samples;
      in_ext     <= current.ext;
    end else begin
      in_valid   <= 1'b0;
      in_half    <= SD_HALF_W'($urandom());
      in_samples <= {SAMPLES_W / 32{$urandom()}};
      in_ext     <= {EXT_LINE_W / 32{$urandom()}};
    end
  end

  // CHECKER
  task automatic check_line(line_item_t want);
    int bad;
    bad = 0;
    for (int i = 0; i < SD_N; i++) begin
      if (out_ext[i] !== want.want_ext[i] || out_decision[i] !== want.want_decision[i]) begin
        if (bad < 4) begin
          $display("line %0d half %0d position %0d: W %0d D %b, the model has W %0d D %b",
                   want.index, want.half, i, int'($signed(out_ext[i])), out_decision[i],
                   int'($signed(want.want_ext[i])), want.want_decision[i]);
        end
        bad++;
      end
    end
    if (bad != 0) errors++;
    lines_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (flight_q.size() == 0) $fatal(1, "output line with nothing sent");
      if (cycle - sent_cycle_q.pop_front() != SD_ENG_LATENCY) latency_errors++;
      check_line(flight_q.pop_front());
    end
  end

  // SEQUENCE
  task automatic wait_drained();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || flight_q.size() != 0 || in_valid) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT + 2 * vectors.size()) $fatal(1, "lines stuck in the engine");
    end
  endtask

  task automatic queue_lines(int first, int count);
    for (int n = first; n < first + count && n < vectors.size(); n++) send_q.push_back(vectors[n]);
  endtask

  initial begin
    int half_point;
    string dir;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=<folder> is required");
    read_vectors({dir, "/sd_engine_lines.hex"});
    if (vectors.size() < MIN_LINES) $fatal(1, "only %0d vector lines", vectors.size());

    cycle          = 0;
    lines_checked  = 0;
    lines_resent   = 0;
    errors         = 0;
    latency_errors = 0;
    valid_pct      = 100;
    in_valid       = 1'b0;
    rst_n          = 1'b0;

    // The first line is offered in reset and taken in the first cycle after it.
    half_point     = vectors.size() / 2;
    queue_lines(0, half_point);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!in_valid) $fatal(1, "no line offered in the first cycle after reset");

    // Full rate for a stretch, then random gaps.
    repeat (200) @(posedge clk);
    valid_pct = 70;
    while (send_q.size() > half_point / 4) @(posedge clk);

    // Reset with the pipeline full. The lines inside are sent again.
    valid_pct = 100;
    repeat (SD_ENG_LATENCY / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!in_valid) $fatal(1, "no line offered in the first cycle after reset");
    if (out_valid) $fatal(1, "output valid right after reset");

    // Second half at full rate with short gaps.
    valid_pct = 90;
    queue_lines(half_point, vectors.size() - half_point);
    wait_drained();
    repeat (SD_ENG_LATENCY + 4) @(posedge clk);

    $display("lines %0d checked, %0d sent again after the reset, %0d cycles", lines_checked,
             lines_resent, cycle);
    if (lines_resent == 0) $fatal(1, "the reset found no line in flight");
    if (lines_checked != vectors.size()) begin
      $fatal(1, "checked %0d lines of %0d", lines_checked, vectors.size());
    end
    if (latency_errors != 0) $fatal(1, "%0d lines left at the wrong latency", latency_errors);
    if (errors != 0) $fatal(1, "%0d lines differ from the model", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
