// Unit testbench of the transmit gearbox against the expected line bit stream.
module tb_msn_tx_gearbox #(
    parameter int LINE_W = msn_pkg::HD_LINE_W
);
  import msn_pkg::*;

  localparam int MAX_CYCLES = 300_000;
  localparam int DRAIN_TIMEOUT = 2_000;
  localparam int MODES = NUM_M + 1;  // five HD values of m and the SD mode

  typedef struct {
    logic [BEAT_W-1:0] data;
    tx_beat_t          beat;
  } beat_item_t;

  logic                  clk;
  logic                  rst_n;
  logic                  srst;
  logic                  in_valid;
  logic                  in_ready;
  logic     [BEAT_W-1:0] in_data;
  tx_beat_t              in_beat;
  logic     [LINE_W-1:0] line_data;
  logic                  line_valid;
  logic                  line_ready;
  logic                  underrun;

  msn_tx_gearbox #(
      .LINE_W(LINE_W)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_srst      (srst),
      .i_beat_valid(in_valid),
      .o_beat_ready(in_ready),
      .i_beat_data (in_data),
      .i_beat      (in_beat),
      .o_line_data (line_data),
      .o_line_valid(line_valid),
      .i_line_ready(line_ready),
      .o_underrun  (underrun)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TEST KNOBS
  int         cycle;
  int         seed;
  int         valid_pct;
  int         ready_pct;
  int         garbage_pct;
  longint     bits_sent;
  longint     bits_checked;
  int         words_moved;
  int         underruns_seen;
  int         full_rate_cycles;
  int         full_rate_words;
  logic       full_rate;
  logic       started;
  beat_item_t send_q           [$];
  logic       stream_q         [$];

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic int beat_bits(tx_beat_t beat);
    if (beat.header) return HDR_W;
    return mode_beat_bits(beat.mode.m_sel);
  endfunction

  // DRIVER
  // Every accepted beat appends its bits to the expected line stream.
  beat_item_t current;

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        for (int b = 0; b < beat_bits(current.beat); b++) stream_q.push_back(current.data[b]);
        bits_sent += longint'(beat_bits(current.beat));
      end
      if (!in_valid || in_ready) begin
        if (send_q.size() > 0 && $urandom_range(99) < valid_pct) begin
          current = send_q.pop_front();
          in_valid <= 1'b1;
          in_data  <= current.data;
          in_beat  <= current.beat;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // LINE CHECK
  always @(posedge clk) begin
    if (!rst_n || srst) begin
      line_ready <= 1'b0;
      started = 1'b0;
    end else begin
      if (underrun !== (line_ready && !line_valid && started)) begin
        $fatal(1, "underrun %b with ready %b valid %b started %b", underrun, line_ready,
               line_valid, started);
      end
      if (underrun) underruns_seen++;
      if (full_rate && started) begin
        full_rate_cycles++;
        if (line_valid) full_rate_words++;
      end
      if (line_valid && line_ready) begin
        if (stream_q.size() < LINE_W) $fatal(1, "line word %0d has bits never sent", words_moved);
        for (int b = 0; b < LINE_W; b++) begin
          if (line_data[b] !== stream_q.pop_front()) begin
            $fatal(1, "line word %0d bit %0d differs", words_moved, b);
          end
        end
        bits_checked += longint'(LINE_W);
        words_moved++;
        started = 1'b1;
      end
      line_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // STIMULUS
  function automatic mode_t mode_of(int index);
    if (index == NUM_M) return '{t_sel: T_2, m_sel: M_256, code: CODE_SD};
    return '{t_sel: t_sel_e'($urandom_range(2)), m_sel: m_sel_e'(index), code: CODE_HD};
  endfunction

  // Bits past the beat length are sometimes filled at random and must not reach the line.
  task automatic queue_frame(mode_t mode);
    beat_item_t item;
    int m;
    int rows;
    int bits;
    m    = mode_m(mode.m_sel);
    rows = mode_rows_per_beat(mode.m_sel);
    bits = mode_beat_bits(mode.m_sel);
    for (int w = 0; w < BEAT_W / 32; w++) item.data[w*32+:32] = $urandom();
    if ($urandom_range(99) >= garbage_pct) item.data[BEAT_W-1:HDR_W] = '0;
    item.beat = '{header: 1'b1, last: 1'b0, chain_start: 1'b0, mode: mode, row: '0};
    send_q.push_back(item);
    for (int first = 0; first < m; first += rows) begin
      for (int w = 0; w < BEAT_W / 32; w++) item.data[w*32+:32] = $urandom();
      if ($urandom_range(99) >= garbage_pct) begin
        for (int b = bits; b < BEAT_W; b++) item.data[b] = 1'b0;
      end
      item.beat = '{
          header: 1'b0,
          last: first + rows == m,
          chain_start: 1'b0,
          mode: mode,
          row: ROW_W'(first)
      };
      send_q.push_back(item);
    end
  endtask

  // With nothing left to send, every complete word must still come out.
  task automatic wait_drained();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || in_valid) @(posedge clk);
    while (stream_q.size() >= LINE_W) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT) $fatal(1, "%0d bits stuck in the gearbox", stream_q.size());
    end
    repeat (10) @(posedge clk);
    if (line_valid) $fatal(1, "line word offered beyond the bits sent");
  endtask

  task automatic soft_reset();
    srst <= 1'b1;
    repeat (2 + $urandom_range(3)) @(posedge clk);
    send_q.delete();
    stream_q.delete();
    srst <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int words_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle            = 0;
    bits_sent        = 0;
    bits_checked     = 0;
    words_moved      = 0;
    underruns_seen   = 0;
    full_rate        = 1'b0;
    full_rate_cycles = 0;
    full_rate_words  = 0;
    valid_pct        = 100;
    ready_pct        = 100;
    garbage_pct      = 30;
    rst_n            = 1'b0;
    srst             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random stalls on both sides, frames of every mode in random order.
    valid_pct = 60;
    ready_pct = 60;
    for (int f = 0; f < 24; f++) queue_frame(mode_of($urandom_range(MODES - 1)));
    repeat (400) @(posedge clk);

    // Soft reset with beats in flight, then the stream starts again from bit 0.
    soft_reset();
    words_before = words_moved;
    valid_pct    = 95;
    ready_pct    = 85;
    for (int f = 0; f < 24; f++) queue_frame(mode_of($urandom_range(MODES - 1)));
    repeat (300) @(posedge clk);
    if (words_moved == words_before) $fatal(1, "no word after the soft reset");
    valid_pct = 40;
    ready_pct = 95;
    wait_drained();

    // Full line rate in every mode: from the first word on, no underrun.
    soft_reset();
    valid_pct      = 100;
    ready_pct      = 100;
    underruns_seen = 0;
    for (int f = 0; f < 6 * MODES; f++) queue_frame(mode_of(f / 6));
    full_rate = 1'b1;
    while (send_q.size() != 0) @(posedge clk);
    full_rate = 1'b0;
    if (underruns_seen != 0) $fatal(1, "%0d underruns at full line rate", underruns_seen);
    if (full_rate_words != full_rate_cycles) begin
      $fatal(1, "%0d words in %0d cycles at full rate", full_rate_words, full_rate_cycles);
    end

    // Random line ready with a full upstream never underruns either.
    ready_pct = 50;
    for (int f = 0; f < 12; f++) queue_frame(mode_of($urandom_range(MODES - 1)));
    while (send_q.size() != 0) @(posedge clk);
    if (underruns_seen != 0) $fatal(1, "%0d underruns with a full upstream", underruns_seen);
    wait_drained();

    // Underruns once the upstream runs dry.
    ready_pct = 100;
    repeat (20) @(posedge clk);
    if (underruns_seen < 10) $fatal(1, "only %0d underruns with an empty upstream", underruns_seen);

    $display("line words %0d bits %0d of %0d sent, full rate %0d words in %0d cycles", words_moved,
             bits_checked, bits_sent, full_rate_words, full_rate_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
