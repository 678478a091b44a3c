// Unit testbench of the HD window store against a model of its bits and flips.
module tb_msn_hd_window;
  import msn_pkg::*;

  parameter int ENGINES = 64;

  localparam int SLOTS = 9;
  localparam int SLOT_ID_W = $clog2(SLOTS);
  localparam int POS_W = ROW_W + 1;
  localparam int OUT_MAX = 6;
  localparam int MAX_CYCLES = 2_000_000;
  // The count of the last beat leaves two cycles after it, and it must also leave within floor(T).
  localparam int COUNT_DELAY = 2;

  // DUT
  logic                                           clk = 1'b0;
  longint                                         now = 0;
  logic                                           rst_n;
  logic                                           ingest_valid;
  rx_beat_t                                       ingest_beat;
  logic     [   BEAT_W-1:0]                       ingest_data;
  logic     [SLOT_ID_W-1:0]                       ingest_slot;
  logic                                           commit_valid;
  logic     [SLOT_ID_W-1:0]                       commit_pair;
  logic     [SLOT_ID_W-1:0]                       commit_prev;
  logic     [    ROW_W-1:0]                       commit_first;
  logic     [  ENGINES-1:0][T_MAX-1:0]            commit_flip_valid;
  logic     [  ENGINES-1:0][T_MAX-1:0][POS_W-1:0] commit_pos;
  logic                                           out_start;
  logic     [SLOT_ID_W-1:0]                       out_slot;
  mode_t                                          out_mode;
  logic                                           out_busy;
  logic                                           out_valid;
  rx_beat_t                                       out_beat;
  logic     [   BEAT_W-1:0]                       out_data;
  logic                                           corr_valid;
  logic                                           corr_last;
  logic     [CNT_ADD_W-1:0]                       corr_ones;
  logic     [CNT_ADD_W-1:0]                       corr_zeros;

  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  msn_hd_window #(
      .M_MAX(M_MAX),
      .E    (ENGINES),
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_ingest_valid     (ingest_valid),
      .i_ingest_beat      (ingest_beat),
      .i_ingest_data      (ingest_data),
      .i_ingest_slot      (ingest_slot),
      .i_commit_valid     (commit_valid),
      .i_commit_pair      (commit_pair),
      .i_commit_prev      (commit_prev),
      .i_commit_first     (commit_first),
      .i_commit_flip_valid(commit_flip_valid),
      .i_commit_pos       (commit_pos),
      .i_out_start        (out_start),
      .i_out_slot         (out_slot),
      .i_out_mode         (out_mode),
      .i_out_uncorrectable(1'b0),
      .i_discard          (1'b0),
      .i_discard_slot     ('0),
      .o_out_busy         (out_busy),
      .o_out_valid        (out_valid),
      .o_out_beat         (out_beat),
      .o_out_data         (out_data),
      .o_corr_valid       (corr_valid),
      .o_corr_last        (corr_last),
      .o_corr_ones        (corr_ones),
      .o_corr_zeros       (corr_zeros)
  );

  // RUN SETTINGS
  // The engine loop runs to a variable, because Verilator unrolls a loop of 64 constant
  // iterations, which made the model at E = 64 much larger.
  int engines;
  int seed;
  int window;
  int passes;
  int blocks;
  int line_rate;
  int m;
  int rows_per_beat;
  int beats;
  int period;
  int ingest_offset;
  int sweep_slots;
  int commit_slots;
  m_sel_e m_sel;
  mode_t mode;

  // MODEL
  // Received bits and accumulated flips per physical slot, bit c of row r at [r][c].
  logic [M_MAX-1:0] model_rx[SLOTS][M_MAX];
  logic [M_MAX-1:0] model_flips[SLOTS][M_MAX];
  logic [M_MAX-1:0] expect_rows[M_MAX];
  logic [M_MAX-1:0] expect_flips[M_MAX];
  int expect_mfi;
  int expect_next_row;
  int expect_ones_q[$];
  int expect_zeros_q[$];
  int blocks_started;
  int blocks_checked;
  int counts_checked;
  longint total_flips;
  longint sum_ones;
  longint sum_zeros;
  int tile_hits[2][8][8];  // plane, tile index, tile of the other axis
  longint start_cycle;
  longint longest_output;
  int commit_phase;
  int case_count;

  function automatic int slot_of(int block);
    return block % (window + 1);
  endfunction

  function automatic logic [M_MAX-1:0] row_mask();
    return (M_MAX'(1) << m) - 1;
  endfunction

  // OUTPUT MONITOR
  int ones_acc;
  int zeros_acc;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (int'(out_beat.row) != expect_next_row) begin
        $fatal(1, "beat row %0d, expected %0d", out_beat.row, expect_next_row);
      end
      if (out_beat.first != (expect_next_row == 0))
        $fatal(1, "first flag at row %0d", out_beat.row);
      if (out_beat.last != (expect_next_row + rows_per_beat >= m)) begin
        $fatal(1, "last flag at row %0d", out_beat.row);
      end
      if (out_beat.mode != mode || int'(out_beat.mfi) != expect_mfi) begin
        $fatal(1, "beat sideband mode %0h mfi %0d, expected %0h %0d", out_beat.mode, out_beat.mfi,
               mode, expect_mfi);
      end
      for (int k = 0; k < rows_per_beat; k++) begin
        logic [M_MAX-1:0] got;
        logic [M_MAX-1:0] want;
        got  = M_MAX'(out_data >> (k * m)) & row_mask();
        want = (expect_rows[expect_next_row+k] ^ expect_flips[expect_next_row+k]) & row_mask();
        if (got !== want) begin
          $fatal(1, "block mfi %0d row %0d: output differs from the model in %0d bits", expect_mfi,
                 expect_next_row + k, $countones(got ^ want));
        end
      end
      expect_next_row += rows_per_beat;
      if (expect_next_row >= m) begin
        blocks_checked++;
        if (now - start_cycle > longest_output) longest_output = now - start_cycle;
      end
    end
    if (rst_n && corr_valid) begin
      ones_acc += int'(corr_ones);
      zeros_acc += int'(corr_zeros);
      sum_ones += longint'(corr_ones);
      sum_zeros += longint'(corr_zeros);
      if (corr_last) begin
        if (expect_ones_q.size() == 0) $fatal(1, "count for a block that was not started");
        if (ones_acc != expect_ones_q[0] || zeros_acc != expect_zeros_q[0]) begin
          $fatal(1, "corrected ones/zeros %0d/%0d, expected %0d/%0d", ones_acc, zeros_acc,
                 expect_ones_q[0], expect_zeros_q[0]);
        end
        void'(expect_ones_q.pop_front());
        void'(expect_zeros_q.pop_front());
        counts_checked++;
        ones_acc  = 0;
        zeros_acc = 0;
      end
    end
  end

  // BAND SLACK
  // Cycles from a band buffer turning ready to the first beat that reads it, a measurement only.
  longint ready_since [2];
  longint least_slack;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (u_dut.u_band.ready_r[b] && ready_since[b] < 0) ready_since[b] = now;
        if (!u_dut.u_band.ready_r[b]) ready_since[b] = -1;
      end
      // The first beat that reads a band is the one whose last row is among its first K rows.
      if (u_dut.u_out.issue && u_dut.u_out.row_end[5:0] < 6'(rows_per_beat)) begin
        int b;
        b = int'(u_dut.u_out.row_end[6]);
        if (ready_since[b] >= 0 && now - ready_since[b] < least_slack) begin
          least_slack = now - ready_since[b];
        end
      end
    end else begin
      ready_since[0] = -1;
      ready_since[1] = -1;
    end
  end

  // STIMULUS HELPERS
  task automatic start_output(int block);
    int s;
    int ones;
    int zeros;
    s = slot_of(block);
    if (blocks_started > blocks_checked) begin
      $fatal(1, "block %0d starts before block %0d left (row %0d of %0d)", block, block - 1,
             expect_next_row, m);
    end
    ones  = 0;
    zeros = 0;
    for (int r = 0; r < m; r++) begin
      expect_rows[r]  = model_rx[s][r];
      expect_flips[r] = model_flips[s][r] & row_mask();
      ones += $countones(model_rx[s][r] & expect_flips[r]);
      zeros += $countones(~model_rx[s][r] & expect_flips[r]);
      model_flips[s][r] = '0;
    end
    expect_ones_q.push_back(ones);
    expect_zeros_q.push_back(zeros);
    expect_mfi = block % 256;
    expect_next_row = 0;
    start_cycle = now;
    blocks_started++;
    out_start = 1'b1;
    out_slot  = SLOT_ID_W'(s);
    out_mode  = mode;
  endtask

  task automatic ingest_beat_of(int block, int beat);
    int s;
    int row;
    s = slot_of(block);
    row = beat * rows_per_beat;
    ingest_valid = 1'b1;
    ingest_slot = SLOT_ID_W'(s);
    ingest_beat = '0;
    ingest_beat.first = (beat == 0);
    ingest_beat.last = (beat == beats - 1);
    ingest_beat.linked = (block != 0);
    ingest_beat.chain_start = (block == 0);
    ingest_beat.mode = mode;
    ingest_beat.mfi = MFI_W'(block);
    ingest_beat.row = ROW_W'(row);
    ingest_data = '0;
    for (int k = 0; k < rows_per_beat; k++) begin
      logic [M_MAX-1:0] bits;
      for (int w = 0; w < M_MAX / 32; w++) bits[w*32+:32] = $urandom;
      bits = bits & row_mask();
      model_rx[s][row+k] = bits;
      ingest_data = ingest_data | (BEAT_W'(bits) << (k * m));
    end
  endtask

  // One slot of decodes: engine e is component first + e of the pair whose rows sit in block.
  task automatic commit_slot(int block, int first, bit first_pair);
    int rs;
    int ps;
    rs = slot_of(block);
    ps = slot_of(block - 1);
    commit_valid = 1'b1;
    commit_pair = SLOT_ID_W'(rs);
    commit_prev = SLOT_ID_W'(ps);
    commit_first = ROW_W'(first);
    commit_flip_valid = '0;
    commit_pos = '0;
    for (int e = 0; e < engines; e++) begin
      int count;
      int j;
      int taken [$];
      j = first + e;
      count = ($urandom % 4 == 0) ? 0 : 1 + $urandom % T_MAX;
      for (int f = 0; f < count; f++) begin
        int s;
        bit fresh;
        s = $urandom % (2 * m);
        fresh = 1'b1;
        foreach (taken[i]) if (taken[i] == s) fresh = 1'b0;
        // Flips into the oldest block never reach the bus.
        if (first_pair && s < m) fresh = 1'b0;
        if (fresh) begin
          taken.push_back(s);
          commit_flip_valid[e][f] = 1'b1;
          commit_pos[e][f] = POS_W'(s);
          total_flips++;
          if (s >= m) begin
            model_flips[rs][j][s-m] ^= 1'b1;
            tile_hits[0][j/64][(s-m)/64]++;
          end else begin
            model_flips[ps][s][j] ^= 1'b1;
            tile_hits[1][j/64][s/64]++;
          end
        end
      end
    end
  endtask

  // CASES
  int pair_order[$];
  longint cycle;

  // At line rate the period is floor(T) and commits take min(N, period) consecutive cycles from
  // commit_phase on, wrapping at the period end, which is the scheduler's order shifted in time.
  // A start phase of 0 or more puts the output start that many cycles after the first commit read
  // of its period, and a negative one draws the phase. A case given an abort period stops two
  // cycles after the output start of that period, with the block still being read, and leaves its
  // traffic to the reset of the next case.
  task automatic run_case(m_sel_e case_m_sel, int case_window, int case_passes, int case_line_rate,
                          int start_phase = -1, int reset_cycles = 4, int abort_period = -1);
    int line_period;
    string pace;

    // The reset starts before the case settings change, so the monitors skip the traffic of an
    // aborted case.
    @(negedge clk);
    rst_n = 1'b0;
    ingest_valid = 1'b0;
    commit_valid = 1'b0;
    out_start = 1'b0;

    m_sel = case_m_sel;
    window = case_window;
    passes = case_passes;
    line_rate = case_line_rate;
    mode = '{t_sel: t_sel_e'($urandom % 3), m_sel: m_sel, code: CODE_HD};
    m = int'(mode_m(m_sel));
    rows_per_beat = int'(mode_rows_per_beat(m_sel));
    beats = m / rows_per_beat;
    sweep_slots = m / ENGINES;
    commit_slots = passes * (window - 1) * sweep_slots;
    line_period = (128 + m * m) / 1280;
    period = line_period;
    commit_phase = 0;
    if (line_rate == 0) begin
      if (period < commit_slots + 8) period = commit_slots + 8;
      if (period < 2 * beats + 48) period = 2 * beats + 48;
    end else begin
      if (commit_slots > period) commit_slots = period;
      // The output starts in cycle 1 of the period and reads its first commit one cycle late.
      commit_phase = (start_phase >= 0) ? (period - start_phase % period) % period
                                        : $urandom % period;
    end
    // The leaving block must be read ahead of the arriving block that reuses its slot.
    ingest_offset = (line_rate != 0) ? OUT_MAX + 18 : period / 2;
    pair_order.delete();
    for (int k = 1; k < window; k += 2) pair_order.push_back(k);
    for (int k = 2; k < window; k += 2) pair_order.push_back(k);
    pace = (line_rate != 0) ? "line rate" : "relaxed";
    $display("case %0d: E %0d m %0d W %0d passes %0d period %0d commit slots %0d from %0d, %s",
             case_count, ENGINES, m, window, passes, period, commit_slots, commit_phase, pace);
    if (line_rate != 0) begin
      $display("case %0d: output start %0d cycles after the first commit read", case_count,
               (period - commit_phase) % period);
    end

    foreach (model_flips[s, r]) model_flips[s][r] = '0;
    foreach (model_rx[s, r]) model_rx[s][r] = '0;
    foreach (tile_hits[a, b, c]) tile_hits[a][b][c] = 0;
    expect_ones_q.delete();
    expect_zeros_q.delete();
    blocks_started = 0;
    blocks_checked = 0;
    counts_checked = 0;
    total_flips = 0;
    longest_output = 0;
    least_slack = 1 << 30;
    ones_acc = 0;
    zeros_acc = 0;
    sum_ones = 0;
    sum_zeros = 0;

    ingest_beat = '0;
    ingest_data = '0;
    ingest_slot = '0;
    commit_pair = '0;
    commit_prev = '0;
    commit_first = '0;
    commit_flip_valid = '0;
    commit_pos = '0;
    out_slot = '0;
    out_mode = mode;
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    for (int p = 0; p < window + 1 + blocks + 1; p++) begin
      int out_at;
      // At line rate the output starts a fixed time after the frame start, as the scheduler does.
      out_at = (line_rate != 0) ? 1 : 1 + $urandom % OUT_MAX;
      for (int c = 0; c < period; c++) begin
        longint g;
        int slot;
        @(negedge clk);
        ingest_valid = 1'b0;
        commit_valid = 1'b0;
        out_start = 1'b0;

        // output of the leaving block
        if (c == out_at && p - window - 1 >= 0 && p - window - 1 < blocks) begin
          start_output(p - window - 1);
        end

        // ingest runs one period behind its own frame start offset
        g = cycle - longint'(ingest_offset);
        if (g >= 0) begin
          int b;
          int rel;
          int beat;
          b = int'(g / longint'(period));
          rel = int'(g % longint'(period));
          beat = (rel * beats + period - 1) / period;
          if (beat < beats && (beat * period) / beats == rel && b < window + 1 + blocks) begin
            ingest_beat_of(b, beat);
          end
        end

        // commits, one sweep of m/E slots per pair
        slot = (c + period - commit_phase) % period;
        if (slot < commit_slots) begin
          int sweep;
          int k;
          int block;
          sweep = slot / sweep_slots;
          k = pair_order[sweep%(window-1)];
          block = p - window + k;
          if (block - 1 >= 0 && !$test$plusargs("nocommit"))
            commit_slot(block, (slot % sweep_slots) * ENGINES, k == 1);
        end
        cycle++;
        if (cycle > longint'(MAX_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
        if (p == abort_period && c == out_at + 2) begin
          $display("case %0d: stopped in period %0d with the output running", case_count, p);
          case_count++;
          return;
        end
      end
    end

    @(negedge clk);
    ingest_valid = 1'b0;
    commit_valid = 1'b0;
    out_start = 1'b0;
    repeat (period + 16) @(negedge clk);

    if (blocks_checked != blocks || counts_checked != blocks) begin
      $fatal(1, "%0d of %0d blocks checked, %0d counts", blocks_checked, blocks, counts_checked);
    end
    if (total_flips == 0 || sum_ones + sum_zeros == 0) $fatal(1, "no flips reached the output");
    for (int a = 0; a < 2; a++) begin
      for (int i = 0; i < m / 64; i++) begin
        for (int j = 0; j < m / 64; j++) begin
          if (tile_hits[a][i][j] == 0) $fatal(1, "plane %0d tile %0d/%0d never flipped", a, i, j);
        end
      end
    end
    $display("case %0d: output %0d cycles from start to last beat, band slack %0d, floor(T) %0d",
             case_count, longest_output, least_slack, line_period);
    $display("case %0d: %0d blocks, %0d flips committed, %0d corrected ones, %0d corrected zeros",
             case_count, blocks, total_flips, sum_ones, sum_zeros);
    if (longest_output + longint'(COUNT_DELAY) >= longint'(line_period)) begin
      $fatal(1, "output of %0d cycles and its count do not fit in floor(T) = %0d", longest_output,
             line_period);
    end
    case_count++;
  endtask

  // WORST BAND FILL
  // Per m, the legal configuration with the most commit slots at E = 64 and three of the start
  // phases at which the band-fill bound leaves no slack.
  localparam int WORST_CASES = 3;
  localparam int WORST_WINDOW[NUM_M] = '{7, 5, 7, 8, 6};
  localparam int WORST_PASSES[NUM_M] = '{2, 4, 3, 3, 5};
  localparam int WORST_PHASE[NUM_M][WORST_CASES] = '{
      '{0, 7, 50},
      '{3, 8, 78},
      '{0, 7, 114},
      '{5, 12, 131},
      '{0, 7, 203}
  };

  // MAIN
  initial begin
    m_sel_e pick_m;
    int pick_window;
    int pick_passes;
    int pick_line_rate;
    int pick_phase;

    engines = ENGINES;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 6;
    rst_n = 1'b0;
    case_count = 0;

    // A single case when its settings are given, otherwise a random case and the line-rate set.
    if ($test$plusargs(
            "m_sel="
        ) || $test$plusargs(
            "window="
        ) || $test$plusargs(
            "passes="
        ) || $test$plusargs(
            "line_rate="
        )) begin
      if (!$value$plusargs("m_sel=%d", pick_m)) pick_m = m_sel_e'($urandom % 5);
      if (!$value$plusargs("window=%d", pick_window)) pick_window = 5 + $urandom % 4;
      if (!$value$plusargs("passes=%d", pick_passes)) pick_passes = 1 + $urandom % 2;
      if (!$value$plusargs("line_rate=%d", pick_line_rate)) pick_line_rate = 0;
      if (!$value$plusargs("phase=%d", pick_phase)) pick_phase = -1;
      run_case(pick_m, pick_window, pick_passes, pick_line_rate, pick_phase);
    end else begin
      run_case(m_sel_e'($urandom % 5), 5 + $urandom % 4, 1 + $urandom % 2, 0);
      // A reset of one cycle with the output, commits and band fills of the last case in flight
      pick_window = 5 + $urandom % 4;
      run_case(m_sel_e'($urandom % 5), pick_window, 1, 1, -1, 4, pick_window + 2);
      run_case(m_sel_e'($urandom % 5), 5 + $urandom % 4, 1 + $urandom % 2, 0, -1, 1);
      // Smaller E truncates the schedule, so every cycle of the period carries a commit and the
      // slack is only reported.
      for (int sel = 0; sel < NUM_M; sel++) begin
        for (int k = 0; k < WORST_CASES; k++) begin
          run_case(m_sel_e'(sel), WORST_WINDOW[sel], WORST_PASSES[sel], 1, WORST_PHASE[sel][k]);
          if (ENGINES == 64 && least_slack != 0) begin
            $fatal(1, "band slack %0d at a start phase where the bound leaves none", least_slack);
          end
        end
      end
    end

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(4 * MAX_CYCLES);
    $fatal(1, "watchdog timeout");
  end

endmodule
