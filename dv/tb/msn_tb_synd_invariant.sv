// Simulation check that every stored syndrome equals the one recomputed from the window bits.
module msn_tb_synd_invariant #(
    parameter int GF_M = 10,
    parameter int GF_POLY = 'h409,
    parameter int M_MAX = 512,
    parameter int M_NUM = 5,
    parameter int M_STEP = 64,
    parameter int E = 64,
    parameter int T_MAX = 4,
    parameter int PAIRS = 10,
    parameter int WIN_SLOTS = 9,
    parameter int BEAT_ROWS = 8,
    parameter int BEAT_W = 2048,
    parameter bit ENABLE = 1'b0,  // check without +synd_check
    localparam int NUM_S = T_MAX,
    localparam int PAIR_W = $clog2(PAIRS),
    localparam int WIN_SLOT_W = $clog2(WIN_SLOTS),
    localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1,
    localparam int ROW_W = $clog2(M_MAX),
    localparam int POS_W = ROW_W + 1,
    localparam int SYND_BITS = GF_M * NUM_S + 1
) (
    input logic i_clk,
    input logic i_rst_n, // reset of the syndrome store

    // INGEST
    input logic                  i_ingest_valid,
    input logic [WIN_SLOT_W-1:0] i_ingest_slot,
    input logic [    PAIR_W-1:0] i_ingest_entry,
    input logic [    PAIR_W-1:0] i_ingest_next_entry,
    input logic                  i_ingest_first,
    input logic                  i_ingest_clear,
    input logic [   M_SEL_W-1:0] i_ingest_m_sel,
    input logic [     ROW_W-1:0] i_ingest_row,
    input logic [    BEAT_W-1:0] i_ingest_data,

    // COMMIT
    input logic                                        i_commit_valid,
    input logic [    PAIR_W-1:0]                       i_commit_pair,
    input logic [    PAIR_W-1:0]                       i_commit_prev,
    input logic                                        i_commit_prev_valid,
    input logic [    PAIR_W-1:0]                       i_commit_next,
    input logic                                        i_commit_next_valid,
    input logic [WIN_SLOT_W-1:0]                       i_commit_slot,
    input logic [WIN_SLOT_W-1:0]                       i_commit_prev_slot,
    input logic [     ROW_W-1:0]                       i_commit_first,
    input logic [   M_SEL_W-1:0]                       i_commit_m_sel,
    input logic [         E-1:0][T_MAX-1:0]            i_commit_flip_valid,
    input logic [         E-1:0][T_MAX-1:0][POS_W-1:0] i_commit_pos,

    // UNCORRECTABLE CHECK
    input logic              i_check_valid,
    input logic [PAIR_W-1:0] i_check_pair,
    input logic [ NUM_S-1:0] i_check_synd_en,
    input logic              i_check_done,
    input logic              i_check_nonzero,

    // STORED SYNDROMES
    input logic [PAIRS-1:0][SYND_BITS-1:0] i_stored[M_MAX]
);

  // A beat or commit seen at a clock edge is in the stored syndromes read two edges later. A check
  // request reads them one edge later, so its answer reflects the events up to the edge before it.
  localparam int STORE_LATENCY = 2;
  localparam int ORDER = (1 << GF_M) - 1;
  localparam int NONE = -1;

  typedef logic [SYND_BITS-1:0] synd_t;

  // FIELD
  // Built from the polynomial here, so the check shares no table with rtl/.
  synd_t bit_synd[ORDER];
  synd_t parity_synd;

  function automatic void build_field();
    int exp_table[ORDER];
    exp_table[0] = 1;
    for (int i = 1; i < ORDER; i++) begin
      exp_table[i] = exp_table[i-1] << 1;
      if ((exp_table[i] >> GF_M) != 0) exp_table[i] ^= GF_POLY;
    end
    for (int x = 0; x < ORDER; x++) begin
      bit_synd[x] = '0;
      bit_synd[x][SYND_BITS-1] = 1'b1;
      for (int s = 0; s < NUM_S; s++) begin
        bit_synd[x][s*GF_M+:GF_M] = GF_M'(exp_table[((2*s+1)*x)%ORDER]);
      end
    end
    parity_synd = '0;
    parity_synd[SYND_BITS-1] = 1'b1;
  endfunction

  // Position at exponent -1 is the extended parity bit.
  function automatic synd_t position_synd(int exponent);
    return (exponent < 0) ? parity_synd : bit_synd[exponent];
  endfunction

  function automatic int m_of(int m_sel);
    return M_MAX - M_STEP * (M_NUM - 1 - m_sel);
  endfunction

  function automatic int rows_of(int m);
    int rows;
    rows = 1;
    for (int k = 1; k <= BEAT_ROWS; k++) begin
      if (k * m <= BEAT_W && m % k == 0) rows = k;
    end
    return rows;
  endfunction

  // WINDOW COPY
  logic [M_MAX-1:0] window_bits[WIN_SLOTS][M_MAX];  // row r of slot x at [x][r]
  int window_m[WIN_SLOTS];
  bit row_dirty[WIN_SLOTS][M_MAX];
  bit column_dirty[WIN_SLOTS][M_MAX];
  synd_t row_synd[WIN_SLOTS][M_MAX];
  synd_t column_synd[WIN_SLOTS][M_MAX];

  // PAIR ENTRIES
  bit tracked[PAIRS];
  int row_slot[PAIRS];  // NONE until the rows arrive
  int column_slot[PAIRS];  // NONE for the all-zero predecessor

  function automatic synd_t row_value(int x, int r);
    int m;
    if (row_dirty[x][r]) begin
      m = window_m[x];
      row_synd[x][r] = '0;
      for (int c = 0; c < m; c++) begin
        if (window_bits[x][r][c]) row_synd[x][r] ^= position_synd(m - 2 - c);
      end
      row_dirty[x][r] = 1'b0;
    end
    return row_synd[x][r];
  endfunction

  function automatic synd_t column_value(int x, int c);
    int m;
    if (column_dirty[x][c]) begin
      m = window_m[x];
      column_synd[x][c] = '0;
      for (int r = 0; r < m; r++) begin
        if (window_bits[x][r][c]) column_synd[x][c] ^= position_synd(2 * m - 2 - r);
      end
      column_dirty[x][c] = 1'b0;
    end
    return column_synd[x][c];
  endfunction

  function automatic synd_t recomputed(int p, int j);
    synd_t value;
    value = '0;
    if (row_slot[p] != NONE) value ^= row_value(row_slot[p], j);
    if (column_slot[p] != NONE) value ^= column_value(column_slot[p], j);
    return value;
  endfunction

  // CAPTURED EVENTS
  class event_c;
    bit ingest;
    int slot;
    int entry;
    int next_entry;
    bit first;
    bit clear;
    int m_sel;
    int row;
    logic [BEAT_W-1:0] data;
    bit commit;
    int pair;
    int prev;
    bit prev_valid;
    int next;
    bit next_valid;
    int commit_slot;
    int prev_slot;
    int first_index;
    int commit_m_sel;
    logic [E-1:0][T_MAX-1:0] flip_valid;
    logic [E-1:0][T_MAX-1:0][POS_W-1:0] pos;
  endclass

  event_c pending[$];
  int check_due[$];  // pair whose check answer is awaited, NONE if not tracked
  bit check_want[$];
  bit check_pair_pending;
  int check_pair_next;
  synd_t check_mask_next;

  // STATISTICS
  bit enabled;
  longint count_compares;
  longint count_commits;
  longint count_blocks;
  longint count_checks;
  longint count_checks_skipped;
  longint count_untracked;

  function automatic void untrack(int p);
    if (tracked[p]) count_untracked++;
    tracked[p] = 1'b0;
  endfunction

  function automatic void compare_pair(int p, string reason);
    synd_t want;
    if (!tracked[p]) return;
    for (int j = 0; j < M_MAX; j++) begin
      want = recomputed(p, j);
      if (i_stored[j][p] !== want) begin
        $error("%s: pair entry %0d component %0d holds %h, %h recomputed", reason, p, j,
               i_stored[j][p], want);
      end
    end
    count_compares++;
  endfunction

  function automatic void reset_state();
    pending.delete();
    check_due.delete();
    check_want.delete();
    check_pair_pending = 1'b0;
    for (int p = 0; p < PAIRS; p++) begin
      tracked[p] = 1'b0;
      row_slot[p] = NONE;
      column_slot[p] = NONE;
    end
  endfunction

  // INGEST UPDATE
  function automatic void apply_ingest(event_c ev);
    int m;
    int rows;
    m = m_of(ev.m_sel);
    rows = rows_of(m);
    if (ev.first) begin
      // pairs that still refer to the reused slot lose their data
      for (int p = 0; p < PAIRS; p++) begin
        if (row_slot[p] == ev.slot || column_slot[p] == ev.slot) untrack(p);
      end
      window_m[ev.slot] = m;
      for (int r = 0; r < M_MAX; r++) begin
        window_bits[ev.slot][r] = '0;
        row_dirty[ev.slot][r] = 1'b1;
        column_dirty[ev.slot][r] = 1'b1;
      end
      row_slot[ev.entry] = ev.slot;
      if (ev.clear) begin
        column_slot[ev.entry] = NONE;
        tracked[ev.entry] = 1'b1;
      end
      row_slot[ev.next_entry] = NONE;
      column_slot[ev.next_entry] = ev.slot;
      tracked[ev.next_entry] = 1'b1;
      count_blocks++;
    end
    for (int k = 0; k < rows; k++) begin
      for (int c = 0; c < m; c++) window_bits[ev.slot][ev.row+k][c] = ev.data[k*m+c];
      row_dirty[ev.slot][ev.row+k] = 1'b1;
    end
    for (int c = 0; c < m; c++) column_dirty[ev.slot][c] = 1'b1;
  endfunction

  // COMMIT UPDATE
  function automatic void apply_commit(event_c ev);
    int m;
    int j;
    int pos;
    m = m_of(ev.commit_m_sel);
    if (tracked[ev.pair] && (row_slot[ev.pair] != ev.commit_slot
                             || (column_slot[ev.pair] != NONE
                                 && column_slot[ev.pair] != ev.prev_slot))) begin
      $error(
          "commit to pair entry %0d at slots %0d and %0d, but its rows are in %0d, columns in %0d",
          ev.pair, ev.commit_slot, ev.prev_slot, row_slot[ev.pair], column_slot[ev.pair]);
    end
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        if (!ev.flip_valid[e][t]) continue;
        j   = ev.first_index + e;
        pos = int'(ev.pos[e][t]);
        if (pos >= m) begin
          window_bits[ev.commit_slot][j][pos-m] ^= 1'b1;
          row_dirty[ev.commit_slot][j] = 1'b1;
          column_dirty[ev.commit_slot][pos-m] = 1'b1;
          // the store leaves a pair that does not exist without the crossing term
          if (!ev.next_valid) begin
            for (int p = 0; p < PAIRS; p++) begin
              if (column_slot[p] == ev.commit_slot) untrack(p);
            end
          end
        end else begin
          window_bits[ev.prev_slot][pos][j] ^= 1'b1;
          row_dirty[ev.prev_slot][pos]  = 1'b1;
          column_dirty[ev.prev_slot][j] = 1'b1;
          if (!ev.prev_valid) begin
            for (int p = 0; p < PAIRS; p++) begin
              if (row_slot[p] == ev.prev_slot) untrack(p);
            end
          end
        end
      end
    end
    count_commits++;
  endfunction

  // CHECK POINTS
  // A beat and a commit of one edge land together, so the pairs are compared after both.
  function automatic void compare_event(event_c ev);
    if (ev.ingest && ev.row + rows_of(m_of(ev.m_sel)) >= m_of(ev.m_sel)) begin
      compare_pair(ev.entry, "block complete");
    end
    if (ev.commit) begin
      compare_pair(ev.pair, "commit");
      if (ev.next_valid) compare_pair(ev.next, "crossing commit");
      if (ev.prev_valid) compare_pair(ev.prev, "crossing commit");
    end
  endfunction

  // CHECK ANSWER
  function automatic bit masked_nonzero(int p, synd_t mask);
    for (int j = 0; j < M_MAX; j++) begin
      if ((recomputed(p, j) & mask) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // MAIN
  initial begin
    enabled = ENABLE || $test$plusargs("synd_check");
    count_compares = 0;
    count_commits = 0;
    count_blocks = 0;
    count_checks = 0;
    count_checks_skipped = 0;
    count_untracked = 0;
    for (int x = 0; x < WIN_SLOTS; x++) window_m[x] = M_MAX;
    build_field();
    reset_state();
  end

  always @(posedge i_clk) begin
    if (enabled) begin
      event_c ev;

      if (!i_rst_n) begin
        reset_state();
      end else begin
        // events that reached the stored syndromes by this edge
        if (pending.size() == STORE_LATENCY) begin
          ev = pending.pop_front();
          if (ev.ingest) apply_ingest(ev);
          if (ev.commit) apply_commit(ev);
          compare_event(ev);
        end

        // a check request of the last edge reads the state as it stands now
        if (check_pair_pending) begin
          if (tracked[check_pair_next]) begin
            compare_pair(check_pair_next, "uncorrectable check");
            check_due.push_back(check_pair_next);
            check_want.push_back(masked_nonzero(check_pair_next, check_mask_next));
          end else begin
            check_due.push_back(NONE);
            check_want.push_back(1'b0);
          end
        end

        if (i_check_done) begin
          if (check_due.size() == 0) begin
            $error("check answer with no request");
          end else begin
            if (check_due[0] == NONE) begin
              count_checks_skipped++;
            end else if (i_check_nonzero !== check_want[0]) begin
              $error("check of pair entry %0d answered %b, %b recomputed", check_due[0],
                     i_check_nonzero, check_want[0]);
            end else begin
              count_checks++;
            end
            void'(check_due.pop_front());
            void'(check_want.pop_front());
          end
        end

        check_pair_pending = i_check_valid;
        if (i_check_valid) begin
          check_pair_next = int'(i_check_pair);
          check_mask_next = '0;
          check_mask_next[SYND_BITS-1] = 1'b1;
          for (int s = 0; s < NUM_S; s++) begin
            check_mask_next[s*GF_M+:GF_M] = {GF_M{i_check_synd_en[s]}};
          end
        end

        ev = new();
        ev.ingest = i_ingest_valid;
        if (i_ingest_valid) begin
          ev.slot = int'(i_ingest_slot);
          ev.entry = int'(i_ingest_entry);
          ev.next_entry = int'(i_ingest_next_entry);
          ev.first = i_ingest_first;
          ev.clear = i_ingest_clear;
          ev.m_sel = int'(i_ingest_m_sel);
          ev.row = int'(i_ingest_row);
          ev.data = i_ingest_data;
        end
        ev.commit = i_commit_valid;
        if (i_commit_valid) begin
          ev.pair = int'(i_commit_pair);
          ev.prev = int'(i_commit_prev);
          ev.prev_valid = i_commit_prev_valid;
          ev.next = int'(i_commit_next);
          ev.next_valid = i_commit_next_valid;
          ev.commit_slot = int'(i_commit_slot);
          ev.prev_slot = int'(i_commit_prev_slot);
          ev.first_index = int'(i_commit_first);
          ev.commit_m_sel = int'(i_commit_m_sel);
          ev.flip_valid = i_commit_flip_valid;
          ev.pos = i_commit_pos;
        end
        pending.push_back(ev);
      end
    end
  end

  final begin
    if (enabled) begin
      $display("synd_check: %0d blocks, %0d commits, %0d pair compares, %0d checks", count_blocks,
               count_commits, count_compares, count_checks);
      $display("synd_check: %0d checks of untracked pairs, %0d pairs dropped",
               count_checks_skipped, count_untracked);
    end
  end

endmodule
