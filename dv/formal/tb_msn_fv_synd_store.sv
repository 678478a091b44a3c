// Random legal traffic into the syndrome store harness, so that its properties also run in simulation.
module tb_msn_fv_synd_store #(
    parameter int CYCLES = 20000
);

  localparam int GF_M = 4;
  localparam int GF_POLY = 'h13;
  localparam int M_MAX = 8;
  localparam int M_NUM = 2;
  localparam int M_STEP = 2;
  localparam int E = 2;
  localparam int T_MAX = 2;
  localparam int SLOTS = 3;
  localparam int BEAT_ROWS = 2;
  localparam int BEAT_W = 16;
  localparam int NUM_S = T_MAX;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1;
  localparam int ROW_W = $clog2(M_MAX);
  localparam int POS_W = ROW_W + 1;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        ingest_valid;
  logic [SLOT_IDX_W-1:0]                       ingest_slot;
  logic [SLOT_IDX_W-1:0]                       ingest_next_slot;
  logic                                        ingest_first;
  logic                                        ingest_chain_start;
  logic [   M_SEL_W-1:0]                       ingest_m_sel;
  logic [     ROW_W-1:0]                       ingest_row;
  logic [    BEAT_W-1:0]                       ingest_data;
  logic                                        read_valid;
  logic [SLOT_IDX_W-1:0]                       read_pair;
  logic [     ROW_W-1:0]                       read_first;
  logic                                        commit_valid;
  logic [SLOT_IDX_W-1:0]                       commit_pair;
  logic [     ROW_W-1:0]                       commit_first;
  logic [   M_SEL_W-1:0]                       commit_m_sel;
  logic [SLOT_IDX_W-1:0]                       commit_prev;
  logic                                        commit_prev_valid;
  logic [SLOT_IDX_W-1:0]                       commit_next;
  logic                                        commit_next_valid;
  logic [         E-1:0][T_MAX-1:0]            commit_flip_valid;
  logic [         E-1:0][T_MAX-1:0][POS_W-1:0] commit_pos;
  logic [         E-1:0][T_MAX-1:0][ GF_M-1:0] commit_element;
  logic                                        check_valid;
  logic [SLOT_IDX_W-1:0]                       check_pair;
  logic [     NUM_S-1:0]                       check_synd_en;

  msn_fv_synd_store #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .M_MAX    (M_MAX),
      .M_NUM    (M_NUM),
      .M_STEP   (M_STEP),
      .E        (E),
      .T_MAX    (T_MAX),
      .SLOTS    (SLOTS),
      .BEAT_ROWS(BEAT_ROWS),
      .BEAT_W   (BEAT_W)
  ) u_harness (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_ingest_valid      (ingest_valid),
      .i_ingest_slot       (ingest_slot),
      .i_ingest_next_slot  (ingest_next_slot),
      .i_ingest_first      (ingest_first),
      .i_ingest_chain_start(ingest_chain_start),
      .i_ingest_m_sel      (ingest_m_sel),
      .i_ingest_row        (ingest_row),
      .i_ingest_data       (ingest_data),
      .i_read_valid        (read_valid),
      .i_read_pair         (read_pair),
      .i_read_first        (read_first),
      .i_commit_valid      (commit_valid),
      .i_commit_pair       (commit_pair),
      .i_commit_first      (commit_first),
      .i_commit_m_sel      (commit_m_sel),
      .i_commit_prev       (commit_prev),
      .i_commit_prev_valid (commit_prev_valid),
      .i_commit_next       (commit_next),
      .i_commit_next_valid (commit_next_valid),
      .i_commit_flip_valid (commit_flip_valid),
      .i_commit_pos        (commit_pos),
      .i_commit_element    (commit_element),
      .i_check_valid       (check_valid),
      .i_check_pair        (check_pair),
      .i_check_synd_en     (check_synd_en)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int rand_below(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic int m_of(int select);
    return M_MAX - M_STEP * (M_NUM - 1 - select);
  endfunction

  // alpha^(2m-2-pos), none for the extended parity bit
  function automatic logic [GF_M-1:0] element_of(int m, int pos);
    int value;
    if (pos == 2 * m - 1) return '0;
    value = 1;
    for (int i = 0; i < 2 * m - 2 - pos; i++) begin
      value = value << 1;
      if (((value >> GF_M) & 1) != 0) value = value ^ GF_POLY;
    end
    return GF_M'(value);
  endfunction

  // STIMULUS STATE
  bit open;
  logic [SLOT_IDX_W-1:0] open_slot;
  int open_next;
  int open_m_sel;
  int open_row;
  bit open_zero;  // all-zero block, so that some pairs have zero syndromes
  bit have_last;
  int last_next;
  int last_m_sel;

  // STATISTICS
  int count_blocks;
  int count_commits;
  int count_row_cross;
  int count_column_cross;
  int count_rejected;
  int count_reads;
  int count_checks;
  int count_check_zero;
  int count_check_nonzero;
  int count_resets;

  task automatic drive_idle();
    ingest_valid = 1'b0;
    commit_valid = 1'b0;
    read_valid   = 1'b0;
    check_valid  = 1'b0;
  endtask

  task automatic drive_ingest();
    int m;
    bit start;
    ingest_valid = 1'b0;
    ingest_first = 1'b0;
    ingest_chain_start = 1'b0;
    ingest_slot = '0;
    ingest_next_slot = '0;
    ingest_m_sel = '0;
    ingest_row = '0;
    ingest_data = BEAT_W'($urandom);

    // a new block starts now and then, and rarely cuts the open one
    start = open ? rand_below(64) == 0 : rand_below(3) == 0;
    if (start) begin
      bit chain;
      int slot;
      chain = !have_last || rand_below(6) == 0;
      slot  = have_last ? last_next : rand_below(SLOTS);
      // a linked block needs the entry that collected its predecessor's columns
      if (!chain && u_harness.tracked_r[slot]
          && (u_harness.has_rows_r[slot] || !u_harness.column_valid_r[slot])) begin
        chain = 1'b1;
      end
      if (chain) open_m_sel = rand_below(M_NUM);
      else if (u_harness.tracked_r[slot]) open_m_sel = int'(u_harness.pair_m_sel_r[slot]);
      else open_m_sel = last_m_sel;
      open_slot = SLOT_IDX_W'(slot);
      open_next = (slot + 1) % SLOTS;
      open_row = 0;
      open_zero = rand_below(4) == 0;
      open = 1'b1;
      ingest_first = 1'b1;
      ingest_chain_start = chain;
      have_last = 1'b1;
      last_next = open_next;
      last_m_sel = open_m_sel;
      count_blocks++;
    end else if (!open || rand_below(4) == 0) begin
      return;
    end

    m = m_of(open_m_sel);
    ingest_valid = 1'b1;
    ingest_slot = open_slot;
    ingest_next_slot = SLOT_IDX_W'(open_next);
    ingest_m_sel = M_SEL_W'(open_m_sel);
    ingest_row = ROW_W'(open_row);
    if (open_zero) ingest_data = '0;
    open_row += BEAT_ROWS;
    if (open_row >= m) open = 1'b0;
  endtask

  // A commit is built from the pairing that the harness will hold after this cycle's beat, and
  // sent only when the harness finds it within the contract.
  task automatic drive_commit();
    int candidates[$];
    int pair;
    int m;
    int next;
    logic [SLOT_IDX_W-1:0] prev;
    bit rows;
    bit columns;
    bit row_flip;
    bit column_flip;
    commit_valid = 1'b0;
    commit_flip_valid = '0;
    commit_pos = '0;
    commit_element = '1;  // flips without a valid bit must not count
    commit_prev_valid = 1'b0;
    commit_next_valid = 1'b0;
    commit_prev = '0;
    commit_next = '0;
    commit_pair = '0;
    commit_first = '0;
    commit_m_sel = '0;
    if (rand_below(3) == 0) return;

    for (int p = 0; p < SLOTS; p++) if (u_harness.ing_tracked[p]) candidates.push_back(p);
    if (candidates.size() == 0) return;
    pair = candidates[rand_below(candidates.size())];
    m = m_of(int'(u_harness.ing_pair_m_sel[pair]));
    rows = u_harness.ing_has_rows[pair];
    columns = u_harness.ing_column_valid[pair];

    commit_valid = 1'b1;
    commit_pair = SLOT_IDX_W'(pair);
    commit_m_sel = u_harness.ing_pair_m_sel[pair];
    commit_first = ROW_W'(E * rand_below(m / E));
    row_flip = 1'b0;
    column_flip = 1'b0;
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        int pos;
        bit clash;
        if (rand_below(2) == 0) continue;
        if (rows && (!columns || rand_below(2) == 0)) pos = m + rand_below(m);
        else if (columns) pos = rand_below(m);
        else continue;
        clash = 1'b0;
        for (int u = 0; u < t; u++)
        clash |= commit_flip_valid[e][u] && int'(commit_pos[e][u]) == pos;
        if (clash) continue;
        commit_flip_valid[e][t] = 1'b1;
        commit_pos[e][t] = POS_W'(pos);
        commit_element[e][t] = element_of(m, pos);
        if (pos >= m) row_flip = 1'b1;
        else column_flip = 1'b1;
      end
    end

    next = -1;
    for (int n = 0; n < SLOTS; n++) begin
      if (u_harness.ing_tracked[n] && u_harness.ing_column_valid[n]
          && int'(u_harness.ing_column_src[n]) == pair) begin
        next = n;
      end
    end
    if (row_flip && next >= 0) begin
      commit_next_valid = 1'b1;
      commit_next = SLOT_IDX_W'(next);
    end
    prev = u_harness.ing_column_src[pair];
    if (column_flip && columns && u_harness.ing_tracked[prev] && u_harness.ing_has_rows[prev]) begin
      commit_prev_valid = 1'b1;
      commit_prev = prev;
    end
  endtask

  // TEST
  initial begin
    int cycle;
    count_blocks = 0;
    count_commits = 0;
    count_row_cross = 0;
    count_column_cross = 0;
    count_rejected = 0;
    count_reads = 0;
    count_checks = 0;
    count_check_zero = 0;
    count_check_nonzero = 0;
    count_resets = 0;
    open = 1'b0;
    have_last = 1'b0;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reset now and then, also in the middle of a block
      if (rand_below(2000) == 0) begin
        rst_n = 1'b0;
        open = 1'b0;
        have_last = 1'b0;
        count_resets++;
      end else begin
        rst_n = 1'b1;
      end

      if (rst_n) begin
        drive_ingest();
        #1;
        drive_commit();
        #1;
      end else begin
        drive_idle();
      end
      if (commit_valid && !u_harness.contract_met) begin
        commit_valid = 1'b0;
        count_rejected++;
      end
      if (commit_valid && rst_n) begin
        count_commits++;
        if (commit_next_valid) count_row_cross++;
        if (commit_prev_valid) count_column_cross++;
      end

      read_valid = rand_below(2) == 0;
      read_pair = SLOT_IDX_W'(rand_below(SLOTS));
      read_first = ROW_W'(rand_below(M_MAX));
      check_valid = rand_below(4) == 0;
      check_pair = SLOT_IDX_W'(rand_below(SLOTS));
      check_synd_en = NUM_S'($urandom);
      if (rst_n && read_valid && u_harness.tracked_r[read_pair]) count_reads++;
      if (rst_n && check_valid && u_harness.tracked_r[check_pair]) begin
        count_checks++;
        if (u_harness.check_expect) count_check_nonzero++;
        else count_check_zero++;
      end
    end

    @(negedge clk);
    drive_idle();
    repeat (5) @(posedge clk);

    $display(
        "synd store: %0d blocks, %0d commits (%0d crossing rows, %0d crossing columns), %0d rejected",
        count_blocks, count_commits, count_row_cross, count_column_cross, count_rejected);
    $display(
        "synd store: %0d reads and %0d checks of tracked pairs (%0d zero, %0d nonzero), %0d resets",
        count_reads, count_checks, count_check_zero, count_check_nonzero, count_resets);
    if (count_row_cross < 100 || count_column_cross < 100 || count_check_zero < 20
        || count_check_nonzero < 100 || count_resets < 2) begin
      $display("TEST FAILED: stimulus did not reach every case");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
