// Unit testbench of the staircase encoder, with every component checked by its syndromes.
module tb_msn_hd_encoder;
  import msn_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int CHAIN_BLOCKS = 3;
  localparam int GF_ORDER = (1 << GF_M) - 1;
  localparam int DRAIN_TIMEOUT = 200_000;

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
  logic                  out_valid;
  logic                  out_ready;
  logic     [BEAT_W-1:0] out_data;
  tx_beat_t              out_beat;

  msn_hd_encoder dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_beat_valid (in_valid),
      .o_beat_ready (in_ready),
      .i_beat_data  (in_data),
      .i_beat       (in_beat),
      .o_coded_valid(out_valid),
      .i_coded_ready(out_ready),
      .o_coded_data (out_data),
      .o_coded_beat (out_beat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TEST KNOBS
  int                    cycle;
  int                    seed;
  int                    valid_pct;
  int                    ready_pct;
  int                    garbage_pct;
  int                    beats_checked;
  int                    blocks_checked;
  int                    components_checked;
  int                    last_out_cycle;
  int                    full_rate_gaps;
  logic                  full_rate;
  beat_item_t            send_q             [       $];
  beat_item_t            expect_q           [       $];

  // GF(2^10) REFERENCE
  logic       [GF_M-1:0] alpha_pow          [GF_ORDER];

  initial begin
    logic [GF_M:0] value;
    value = (GF_M + 1)'(1);
    for (int i = 0; i < GF_ORDER; i++) begin
      alpha_pow[i] = value[GF_M-1:0];
      value = value << 1;
      if (value[GF_M]) value = value ^ GF_POLY;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DRIVER
  beat_item_t current;

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) expect_q.push_back(current);
      if (!in_valid || in_ready) begin
        if (send_q.size() > 0 && $urandom_range(99) < valid_pct) begin
          current = send_q.pop_front();
          in_valid <= 1'b1;
          in_data  <= current.data;
          in_beat  <= current.beat;
        end else begin
          in_valid <= 1'b0;
          in_data  <= {BEAT_W / 32{$urandom()}};
        end
      end
    end
  end

  // OUTPUT CHECK
  logic  [M_MAX-1:0] rows_now   [M_MAX];
  logic  [M_MAX-1:0] rows_prev  [M_MAX];
  logic              prev_valid;
  mode_t             prev_mode;

  function automatic void check_components(mode_t mode, logic chain_start);
    int m;
    int t;
    logic [GF_M-1:0] syndrome[T_MAX];
    logic parity;
    logic bit_value;
    int exponent;
    m = mode_m(mode.m_sel);
    t = mode_t_value(mode.t_sel);
    if (!chain_start && !(prev_valid && prev_mode == mode)) begin
      $fatal(1, "block without chain start has no checked predecessor");
    end
    for (int j = 0; j < m; j++) begin
      parity = 1'b0;
      for (int k = 0; k < T_MAX; k++) syndrome[k] = '0;
      for (int s = 0; s < 2 * m; s++) begin
        if (s < m) bit_value = chain_start ? 1'b0 : rows_prev[s][j];
        else bit_value = rows_now[j][s-m];
        parity = parity ^ bit_value;
        if (bit_value && s <= 2 * m - 2) begin
          exponent = 2 * m - 2 - s;
          for (int k = 0; k < t; k++) begin
            syndrome[k] = syndrome[k] ^ alpha_pow[((2*k+1)*exponent)%GF_ORDER];
          end
        end
      end
      for (int k = 0; k < t; k++) begin
        if (syndrome[k] != '0) begin
          $fatal(1, "m %0d t %0d component %0d: S%0d = %h", m, t, j, 2 * k + 1, syndrome[k]);
        end
      end
      if (parity) $fatal(1, "m %0d t %0d component %0d: odd parity", m, t, j);
      components_checked++;
    end
    for (int r = 0; r < m; r++) rows_prev[r] = rows_now[r];
    prev_valid = 1'b1;
    prev_mode  = mode;
    blocks_checked++;
  endfunction

  function automatic void check_beat(logic [BEAT_W-1:0] data, tx_beat_t beat);
    beat_item_t want;
    int m;
    int rows;
    int info;
    if (expect_q.size() == 0) $fatal(1, "output beat with nothing sent");
    want = expect_q.pop_front();
    if (beat != want.beat) $fatal(1, "sideband %h, expected %h", beat, want.beat);
    if (beat.header) begin
      if (data != want.data) $fatal(1, "header beat changed");
    end else begin
      m    = mode_m(beat.mode.m_sel);
      rows = mode_rows_per_beat(beat.mode.m_sel);
      info = m - mode_parity(beat.mode.t_sel);
      for (int k = 0; k < rows; k++) begin
        for (int c = 0; c < m; c++) begin
          if (c < info && data[k*m+c] != want.data[k*m+c]) begin
            $fatal(1, "row %0d column %0d: information bit changed", int'(beat.row) + k, c);
          end
          rows_now[int'(beat.row)+k][c] = data[k*m+c];
        end
      end
      if (beat.last) check_components(beat.mode, beat.chain_start);
    end
    beats_checked++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || srst) begin
      out_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        check_beat(out_data, out_beat);
        if (full_rate && last_out_cycle >= 0 && cycle != last_out_cycle + 1) full_rate_gaps++;
        last_out_cycle <= cycle;
      end
      out_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // STIMULUS
  task automatic queue_frame(mode_t mode, logic chain_start);
    beat_item_t item;
    int m;
    int rows;
    int info;
    m    = mode_m(mode.m_sel);
    rows = mode_rows_per_beat(mode.m_sel);
    info = m - mode_parity(mode.t_sel);

    item.data = '0;
    for (int b = 0; b < HDR_W; b++) item.data[b] = 1'($urandom());
    item.beat = '{header: 1'b1, last: 1'b0, chain_start: chain_start, mode: mode, row: '0};
    send_q.push_back(item);

    for (int first = 0; first < m; first += rows) begin
      item.data = '0;
      for (int k = 0; k < rows; k++) begin
        for (int c = 0; c < m; c++) begin
          if (c < info || $urandom_range(99) < garbage_pct) item.data[k*m+c] = 1'($urandom());
        end
      end
      item.beat = '{
          header: 1'b0,
          last: first + rows == m,
          chain_start: chain_start,
          mode: mode,
          row: ROW_W'(first)
      };
      send_q.push_back(item);
    end
  endtask

  task automatic queue_chain(mode_t mode, int blocks);
    for (int b = 0; b < blocks; b++) queue_frame(mode, b == 0);
  endtask

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || expect_q.size() != 0 || in_valid) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT) $fatal(1, "beats stuck in the encoder");
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic soft_reset();
    srst <= 1'b1;
    repeat (3) @(posedge clk);
    send_q.delete();
    expect_q.delete();
    prev_valid = 1'b0;
    srst <= 1'b0;
    @(posedge clk);
  endtask

  function automatic mode_t hd_mode(int m_index, int t_index);
    return '{t_sel: t_sel_e'(t_index), m_sel: m_sel_e'(m_index), code: CODE_HD};
  endfunction

  task automatic expect_blocks(int start_count, int blocks);
    if (blocks_checked - start_count != blocks) begin
      $fatal(1, "checked %0d blocks, expected %0d", blocks_checked - start_count, blocks);
    end
  endtask

  initial begin
    int start_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle              = 0;
    beats_checked      = 0;
    blocks_checked     = 0;
    components_checked = 0;
    full_rate          = 1'b0;
    full_rate_gaps     = 0;
    last_out_cycle     = -1;
    prev_valid         = 1'b0;
    valid_pct          = 100;
    ready_pct          = 100;
    garbage_pct        = 0;
    rst_n              = 1'b0;
    srst               = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every m and t with random stalls on both sides.
    valid_pct   = 70;
    ready_pct   = 60;
    start_count = blocks_checked;
    for (int mi = 0; mi < NUM_M; mi++) begin
      for (int ti = 0; ti < 3; ti++) queue_chain(hd_mode(mi, ti), CHAIN_BLOCKS);
    end
    wait_drained();
    expect_blocks(start_count, NUM_M * 3 * CHAIN_BLOCKS);

    // Soft reset in the middle of the second block, then new chains.
    start_count = blocks_checked;
    queue_chain(hd_mode(2, 1), CHAIN_BLOCKS);
    while (blocks_checked == start_count) @(posedge clk);
    repeat (30 + $urandom_range(20)) @(posedge clk);
    if (blocks_checked != start_count + 1) $fatal(1, "soft reset missed the second block");
    soft_reset();
    start_count = blocks_checked;
    queue_chain(hd_mode(2, 1), 2);
    queue_chain(hd_mode(0, 2), 2);
    wait_drained();
    expect_blocks(start_count, 4);

    // Stray bits in the parity columns must not reach the line.
    start_count = blocks_checked;
    garbage_pct = 50;
    queue_chain(hd_mode(4, 0), 2);
    queue_chain(hd_mode(1, 2), 2);
    wait_drained();
    expect_blocks(start_count, 4);
    garbage_pct = 0;

    // Full rate, one beat per cycle through mode changes.
    valid_pct   = 100;
    ready_pct   = 100;
    repeat (2) @(posedge clk);
    start_count    = blocks_checked;
    full_rate      = 1'b1;
    last_out_cycle = -1;
    for (int mi = NUM_M - 1; mi >= 0; mi--) queue_chain(hd_mode(mi, mi % 3), 2);
    wait_drained();
    full_rate = 1'b0;
    expect_blocks(start_count, 2 * NUM_M);
    if (full_rate_gaps != 0) $fatal(1, "%0d gaps in the output at full rate", full_rate_gaps);

    $display("beats %0d blocks %0d components %0d cycles %0d", beats_checked, blocks_checked,
             components_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
