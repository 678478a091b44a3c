// Unit testbench of the syndrome store against a window model.

// The invariant checker is compiled with the testbench, because the unit build takes one file.
`include "dv/tb/msn_tb_synd_invariant.sv"

module tb_msn_hd_syndrome_store #(
    parameter int GF_M = 10,
    parameter int GF_POLY = 'h409,
    parameter int M_MAX = 512,
    parameter int M_NUM = 5,
    parameter int M_STEP = 64,
    parameter int E = 16,
    parameter int BEAT_ROWS = 8,
    parameter int BEAT_W = 2048
);

  localparam int T_MAX = 4;
  localparam int NUM_S = T_MAX;
  localparam int SLOTS = 9;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1;
  localparam int ROW_W = $clog2(M_MAX);
  localparam int POS_W = ROW_W + 1;
  localparam int GROUPS = M_MAX / E;
  localparam int SYND_BITS = GF_M * NUM_S + 1;
  localparam int ORDER = (1 << GF_M) - 1;
  localparam int LATENCY = 2;  // commit or beat to stored syndrome, in cycles
  localparam int CHECK_LATENCY = 3;

  typedef logic [SYND_BITS-1:0] synd_t;

  // REFERENCE FIELD
  // Built here from the polynomial by repeated multiplication by alpha, independent of rtl/.
  int exp_table[  ORDER];
  int log_table[ORDER+1];

  function automatic int alpha_pow(int k, int exponent);
    return exp_table[(k*exponent)%ORDER];
  endfunction

  function automatic int gf_mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return exp_table[(log_table[a]+log_table[b])%ORDER];
  endfunction

  function automatic int gf_div(int a, int b);
    if (a == 0) return 0;
    return exp_table[(log_table[a]-log_table[b]+ORDER)%ORDER];
  endfunction

  // S_1 to S_(2t-1) and the parity count in the uncorrectable check of a pair of strength t.
  // Located element of a flip, none for the extended parity bit.
  function automatic logic [GF_M-1:0] element_of(int m, int pos);
    return (pos == 2 * m - 1) ? '0 : GF_M'(exp_table[(2*m-2-pos)%ORDER]);
  endfunction

  function automatic synd_t check_mask(int t);
    synd_t mask;
    mask = '0;
    mask[SYND_BITS-1] = 1'b1;
    for (int s = 0; s < t; s++) mask[s*GF_M+:GF_M] = '1;
    return mask;
  endfunction

  function automatic synd_t bit_synd(int exponent);
    synd_t result;
    result = '0;
    result[SYND_BITS-1] = 1'b1;
    if (exponent >= 0) begin
      for (int s = 0; s < NUM_S; s++) result[s*GF_M+:GF_M] = GF_M'(alpha_pow(2 * s + 1, exponent));
    end
    return result;
  endfunction

  // DUT
  logic                                            clk;
  logic                                            rst_n;
  logic                                            ingest_valid;
  logic [SLOT_IDX_W-1:0]                           ingest_slot;
  logic [SLOT_IDX_W-1:0]                           ingest_next_slot;
  logic                                            ingest_first;
  logic                                            ingest_chain_start;
  logic [   M_SEL_W-1:0]                           ingest_m_sel;
  logic [     ROW_W-1:0]                           ingest_row;
  logic [    BEAT_W-1:0]                           ingest_data;
  logic                                            read_valid;
  logic [SLOT_IDX_W-1:0]                           read_pair;
  logic [     ROW_W-1:0]                           read_first;
  logic                                            read_out_valid;
  logic [         E-1:0][SYND_BITS-1:0]            read_synd;
  logic                                            commit_valid;
  logic [SLOT_IDX_W-1:0]                           commit_pair;
  logic [     ROW_W-1:0]                           commit_first;
  logic [   M_SEL_W-1:0]                           commit_m_sel;
  logic [SLOT_IDX_W-1:0]                           commit_prev;
  logic                                            commit_prev_valid;
  logic [SLOT_IDX_W-1:0]                           commit_next;
  logic                                            commit_next_valid;
  logic [         E-1:0][    T_MAX-1:0]            commit_flip_valid;
  logic [         E-1:0][    T_MAX-1:0][POS_W-1:0] commit_pos;
  logic [         E-1:0][    T_MAX-1:0][ GF_M-1:0] commit_element;
  logic                                            check_valid;
  logic [SLOT_IDX_W-1:0]                           check_pair;
  logic [     NUM_S-1:0]                           check_synd_en;
  logic                                            check_out_valid;
  logic                                            check_nonzero;

  msn_hd_syndrome_store #(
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
  ) dut (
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
      .o_read_valid        (read_out_valid),
      .o_read_synd         (read_synd),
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
      .i_check_synd_en     (check_synd_en),
      .o_check_valid       (check_out_valid),
      .o_check_nonzero     (check_nonzero)
  );

  // INVARIANT CHECKER
  // The checker that is bound into the decoder runs here on every seed. A pair entry keeps its
  // rows in the window slot of the same number.
  msn_tb_synd_invariant #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .M_MAX    (M_MAX),
      .M_NUM    (M_NUM),
      .M_STEP   (M_STEP),
      .E        (E),
      .T_MAX    (T_MAX),
      .PAIRS    (SLOTS),
      .WIN_SLOTS(SLOTS),
      .BEAT_ROWS(BEAT_ROWS),
      .BEAT_W   (BEAT_W),
      .ENABLE   (1'b1)
  ) u_invariant (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_ingest_valid     (ingest_valid),
      .i_ingest_slot      (ingest_slot),
      .i_ingest_entry     (ingest_slot),
      .i_ingest_next_entry(ingest_next_slot),
      .i_ingest_first     (ingest_first),
      .i_ingest_clear     (ingest_chain_start),
      .i_ingest_m_sel     (ingest_m_sel),
      .i_ingest_row       (ingest_row),
      .i_ingest_data      (ingest_data),
      .i_commit_valid     (commit_valid),
      .i_commit_pair      (commit_pair),
      .i_commit_prev      (commit_prev),
      .i_commit_prev_valid(commit_prev_valid),
      .i_commit_next      (commit_next),
      .i_commit_next_valid(commit_next_valid),
      .i_commit_slot      (commit_pair),
      .i_commit_prev_slot (commit_prev),
      .i_commit_first     (commit_first),
      .i_commit_m_sel     (commit_m_sel),
      .i_commit_flip_valid(commit_flip_valid),
      .i_commit_pos       (commit_pos),
      .i_check_valid      (check_valid),
      .i_check_pair       (check_pair),
      .i_check_synd_en    (check_synd_en),
      .i_check_done       (check_out_valid),
      .i_check_nonzero    (check_nonzero),
      .i_stored           (dut.unit_synd)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // WINDOW MODEL
  // Control state has two copies: index 0 is as driven, index 1 as stored in the DUT.
  localparam int NOW = 0;
  localparam int LANDED = 1;

  int col_src[2][SLOTS];  // slot of the pair's column block, -1 for a zero predecessor
  bit row_live[2][SLOTS];  // the block in the slot is the pair's row block
  bit row_done[2][SLOTS];
  bit pair_init[2][SLOTS];
  int pair_m[2][SLOTS];
  int pair_t[2][SLOTS];

  logic [M_MAX-1:0] blk[SLOTS][M_MAX];  // landed bits, row r at blk[x][r]
  int blk_m[SLOTS];
  bit row_dirty[SLOTS][M_MAX];
  bit col_dirty[SLOTS][M_MAX];
  synd_t row_cache[SLOTS][M_MAX];
  synd_t col_cache[SLOTS][M_MAX];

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

  // OPERATIONS
  class op_c;
    bit beat;
    int slot;
    int next_slot;
    bit first;
    bit chain_start;
    int m_sel;
    int t;
    int row;
    logic [BEAT_W-1:0] data;
    bit last;
    bit commit;
    int toggle_slot[$];
    int toggle_row[$];
    int toggle_col[$];
  endclass

  op_c in_flight[$];

  // CHAIN RESTART
  // A chain-start block clears the entry that collected its predecessor's columns. Decodes of
  // the predecessor's own pair issued before the clear still name that entry as their crossing,
  // so the decoder drops those crossings for L_D + 2 cycles from the first beat. Here every cycle
  // of that span commits row-half flips of the predecessor's pair with the crossing dropped as
  // the decoder does, and the cleared entry must keep the all-zero predecessor.
  localparam int DECODE_LATENCY = 16;
  localparam int RESTART_SPAN = DECODE_LATENCY + 2;

  int restart_wait;
  int restart_entry;
  int restart_source;

  // Control updates shared by the driven and the landed copy.
  function automatic void apply_control(int copy, op_c op);
    int m;
    if (!op.beat) return;
    m = m_of(op.m_sel);
    if (copy == NOW && op.first && op.chain_start && pair_init[NOW][op.slot]
        && col_src[NOW][op.slot] >= 0) begin
      restart_wait   = RESTART_SPAN + 2;
      restart_entry  = op.slot;
      restart_source = col_src[NOW][op.slot];
    end
    if (op.first) begin
      row_live[copy][op.slot] = 1'b1;
      row_done[copy][op.slot] = 1'b0;
      if (op.chain_start) begin
        col_src[copy][op.slot] = -1;
        pair_init[copy][op.slot] = 1'b1;
        pair_m[copy][op.slot] = m;
        pair_t[copy][op.slot] = op.t;
      end
      for (int p = 0; p < SLOTS; p++) begin
        if (p != op.next_slot && col_src[copy][p] == op.slot) pair_init[copy][p] = 1'b0;
      end
      row_live[copy][op.next_slot] = 1'b0;
      row_done[copy][op.next_slot] = 1'b0;
      col_src[copy][op.next_slot] = op.slot;
      pair_init[copy][op.next_slot] = 1'b1;
      pair_m[copy][op.next_slot] = m;
      pair_t[copy][op.next_slot] = op.t;
    end
    if (op.last) row_done[copy][op.slot] = 1'b1;
  endfunction

  function automatic void land(op_c op);
    int m;
    int rows;
    apply_control(LANDED, op);
    if (op.beat) begin
      m = m_of(op.m_sel);
      rows = rows_of(m);
      if (op.first) begin
        blk_m[op.slot] = m;
        for (int r = 0; r < M_MAX; r++) begin
          blk[op.slot][r] = '0;
          row_dirty[op.slot][r] = 1'b1;
          col_dirty[op.slot][r] = 1'b1;
        end
      end
      for (int k = 0; k < rows; k++) begin
        for (int c = 0; c < m; c++) blk[op.slot][op.row+k][c] = op.data[k*m+c];
        row_dirty[op.slot][op.row+k] = 1'b1;
      end
      for (int c = 0; c < m; c++) col_dirty[op.slot][c] = 1'b1;
    end
    foreach (op.toggle_slot[i]) begin
      blk[op.toggle_slot[i]][op.toggle_row[i]][op.toggle_col[i]] ^= 1'b1;
      row_dirty[op.toggle_slot[i]][op.toggle_row[i]] = 1'b1;
      col_dirty[op.toggle_slot[i]][op.toggle_col[i]] = 1'b1;
    end
  endfunction

  // RECOMPUTED SYNDROMES
  function automatic void refresh_caches();
    int m;
    for (int x = 0; x < SLOTS; x++) begin
      m = blk_m[x];
      for (int r = 0; r < M_MAX; r++) begin
        if (row_dirty[x][r]) begin
          row_cache[x][r] = '0;
          for (int c = 0; c < M_MAX; c++) begin
            if (blk[x][r][c]) row_cache[x][r] ^= bit_synd(m - 2 - c);
          end
          row_dirty[x][r] = 1'b0;
        end
      end
      for (int c = 0; c < M_MAX; c++) begin
        if (col_dirty[x][c]) begin
          col_cache[x][c] = '0;
          for (int r = 0; r < M_MAX; r++) begin
            if (blk[x][r][c]) col_cache[x][c] ^= bit_synd(2 * m - 2 - r);
          end
          col_dirty[x][c] = 1'b0;
        end
      end
    end
  endfunction

  function automatic synd_t expected(int p, int j);
    synd_t value;
    value = '0;
    if (row_live[LANDED][p]) value ^= row_cache[p][j];
    if (col_src[LANDED][p] >= 0) value ^= col_cache[col_src[LANDED][p]][j];
    return value;
  endfunction

  // STATISTICS
  longint cycle;
  int count_beats;
  int count_chains;
  int count_commits;
  int count_own;
  int count_cross_next;
  int count_cross_prev;
  int count_cross_skipped;
  int count_restart_commits;
  int count_restart_flips;
  int count_parity_only;
  int count_compares;
  int count_reads;
  int count_checks;
  int count_check_nonzero;
  int count_mask_passed;  // zero only because of the mask
  int count_mask_failed;  // nonzero only in syndromes above S_3
  int count_blocks[M_NUM];

  // STIMULUS STATE
  int perm[SLOTS];
  int arrivals;
  bit arriving;
  int arrive_slot;
  int arrive_next;
  int arrive_row;
  int arrive_m_sel;
  bit arrive_first;
  bit arrive_chain;
  bit arrive_zero;  // block of zeros, so that some pairs have zero syndromes
  int arrive_t;
  int last_m_sel;

  // CODEWORD PHASE
  // A zero chain-start block whose components then receive flips that form codewords of the
  // t = 2 code. Its pair must pass a check at t = 2 and fail one at t = 3 or 4.
  localparam int CODEWORD_CYCLES = 1500;
  localparam int CODEWORD_T = 2;
  localparam int CODEWORD_WEIGHT = 2 * CODEWORD_T + 1;

  bit codeword_phase;
  bit codeword_started;
  int codeword_slot;
  int codeword_group;
  int codeword_pos[E][$];  // flips still to commit, by engine
  int count_codewords;

  function automatic int rand_range(int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic op_c make_beat();
    op_c op;
    int m;
    logic [31:0] word;
    op = new();
    if (!arriving) begin
      if (rand_range(4) != 0) return op;
      arriving = 1'b1;
      arrive_slot = perm[arrivals%SLOTS];
      arrive_next = perm[(arrivals+1)%SLOTS];
      arrive_row = 0;
      arrive_first = 1'b1;
      if (codeword_phase && codeword_started) begin
        arriving = 1'b0;
        return op;
      end
      arrive_chain = arrivals == 0 || rand_range(4) == 0 || codeword_phase;
      arrive_m_sel = last_m_sel;
      if (arrive_chain) begin
        // a new chain takes the block size seen least so far
        for (int v = 0; v < M_NUM; v++) begin
          if (count_blocks[v] < count_blocks[arrive_m_sel]) arrive_m_sel = v;
        end
        arrive_t = 2 + rand_range(T_MAX - 1);
      end
      arrive_zero = rand_range(3) == 0;
      if (codeword_phase) begin
        codeword_started = 1'b1;
        codeword_slot = arrive_slot;
        arrive_zero = 1'b1;
        arrive_t = CODEWORD_T;
      end
      last_m_sel = arrive_m_sel;
    end
    if (rand_range(10) < 3) return op;
    m = m_of(arrive_m_sel);
    op.beat = 1'b1;
    op.slot = arrive_slot;
    op.next_slot = arrive_next;
    op.first = arrive_first;
    op.chain_start = arrive_chain;
    op.m_sel = arrive_m_sel;
    op.t = arrive_t;
    op.row = arrive_row;
    for (int i = 0; i < BEAT_W; i++) begin
      if (i % 32 == 0) word = $urandom();
      op.data[i] = word[i%32];
    end
    if (arrive_zero) begin
      for (int i = 0; i < rows_of(m) * m; i++) op.data[i] = 1'b0;
    end
    arrive_first = 1'b0;
    arrive_row += rows_of(m);
    op.last = arrive_row >= m;
    if (op.last) begin
      arriving = 1'b0;
      arrivals++;
    end
    count_beats++;
    if (op.first && op.chain_start) count_chains++;
    if (op.first) count_blocks[op.m_sel]++;
    return op;
  endfunction

  // Exponents of distinct row-half bits whose S_1 and S_3 cancel: three at random and the two
  // roots of z^2 + A z + (B + A^3) / A, where A and B are S_1 and S_3 of the three.
  function automatic void codeword_exponents(int m, output int exponents[CODEWORD_WEIGHT]);
    int a;
    int b;
    int product;
    int z;
    int roots[$];
    bit clash;
    for (int attempt = 0; attempt < 100000; attempt++) begin
      for (int i = 0; i < 3; i++) exponents[i] = rand_range(m - 1);
      if (exponents[0] == exponents[1] || exponents[0] == exponents[2]
          || exponents[1] == exponents[2]) begin
        continue;
      end
      a = 0;
      b = 0;
      for (int i = 0; i < 3; i++) begin
        a ^= alpha_pow(1, exponents[i]);
        b ^= alpha_pow(3, exponents[i]);
      end
      if (a == 0) continue;
      product = gf_div(b ^ gf_mul(a, gf_mul(a, a)), a);
      roots.delete();
      for (int y = 0; y < m - 1; y++) begin
        z = exp_table[y];
        if ((gf_mul(z, z) ^ gf_mul(a, z) ^ product) == 0) roots.push_back(y);
      end
      if (roots.size() != 2) continue;
      clash = 1'b0;
      for (int i = 0; i < 3; i++) begin
        if (roots[0] == exponents[i] || roots[1] == exponents[i]) clash = 1'b1;
      end
      if (clash) continue;
      exponents[3] = roots[0];
      exponents[4] = roots[1];
      return;
    end
    $fatal(1, "no codeword found at m = %0d", m);
  endfunction

  task automatic drive_codeword_commit(op_c op);
    int b;
    int m;
    int next;
    int exponents[CODEWORD_WEIGHT];
    bit pending;
    synd_t sum;
    b = codeword_slot;
    if (!codeword_started || !(pair_init[NOW][b] && row_live[NOW][b] && row_done[NOW][b])) return;
    if (rand_range(10) < 4) return;
    m = pair_m[NOW][b];
    pending = 1'b0;
    for (int e = 0; e < E; e++) begin
      if (codeword_pos[e].size() != 0) pending = 1'b1;
    end
    if (!pending) begin
      codeword_group = rand_range(m / E);
      for (int e = 0; e < E; e++) begin
        if (rand_range(2) == 0) continue;
        codeword_exponents(m, exponents);
        sum = bit_synd(-1);
        for (int i = 0; i < CODEWORD_WEIGHT; i++) sum ^= bit_synd(exponents[i]);
        if ((sum & check_mask(CODEWORD_T)) != '0 || (sum & check_mask(CODEWORD_T + 1)) == '0) begin
          $fatal(1, "codeword construction failed: %h", sum);
        end
        for (int i = 0; i < CODEWORD_WEIGHT; i++) begin
          codeword_pos[e].push_back(2 * m - 2 - exponents[i]);
        end
        codeword_pos[e].push_back(2 * m - 1);
        codeword_pos[e].shuffle();
        count_codewords++;
      end
    end
    next = -1;
    for (int p = 0; p < SLOTS; p++) begin
      if (pair_init[NOW][p] && col_src[NOW][p] == b) next = p;
    end
    commit_valid = 1'b1;
    commit_pair = SLOT_IDX_W'(b);
    commit_first = ROW_W'(codeword_group * E);
    commit_m_sel = M_SEL_W'((m - M_MAX) / M_STEP + M_NUM - 1);
    commit_prev_valid = 1'b0;
    commit_prev = SLOT_IDX_W'((b + 1) % SLOTS);
    commit_next_valid = next >= 0;
    commit_next = SLOT_IDX_W'(next >= 0 ? next : (b + 2) % SLOTS);
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX && codeword_pos[e].size() != 0; t++) begin
        commit_flip_valid[e][t] = 1'b1;
        commit_pos[e][t] = POS_W'(codeword_pos[e][0]);
        commit_element[e][t] = element_of(m, codeword_pos[e][0]);
        op.toggle_slot.push_back(b);
        op.toggle_row.push_back(codeword_group * E + e);
        op.toggle_col.push_back(codeword_pos[e].pop_front() - m);
        count_own++;
      end
    end
    op.commit = 1'b1;
    count_commits++;
  endtask

  task automatic drive_commit(op_c op);
    int eligible[$];
    int b;
    int m;
    int group;
    int prev;
    int lowest;
    int count;
    int pos;
    int next;
    bit taken[];
    commit_valid = 1'b0;
    commit_flip_valid = '0;
    commit_pos = '0;
    commit_element = '1;  // flips without a valid bit must not count
    if (codeword_phase) begin
      drive_codeword_commit(op);
      return;
    end
    if (restart_wait > 0) restart_wait--;
    if (restart_wait > 0 && pair_init[NOW][restart_source] && row_live[NOW][restart_source]
        && row_done[NOW][restart_source]) begin
      eligible.push_back(restart_source);
    end else begin
      if (rand_range(10) < 4) return;
      for (int p = 0; p < SLOTS; p++) begin
        if (pair_init[NOW][p] && row_live[NOW][p] && row_done[NOW][p]) eligible.push_back(p);
      end
    end
    if (eligible.size() == 0) return;
    b = eligible[rand_range(eligible.size())];
    m = pair_m[NOW][b];
    group = rand_range(m / E);
    prev = col_src[NOW][b];
    next = -1;
    for (int p = 0; p < SLOTS; p++) begin
      if (pair_init[NOW][p] && col_src[NOW][p] == b) next = p;
    end
    commit_valid = 1'b1;
    commit_pair = SLOT_IDX_W'(b);
    commit_first = ROW_W'(group * E);
    commit_m_sel = M_SEL_W'((m - M_MAX) / M_STEP + M_NUM - 1);
    commit_prev_valid = prev >= 0 && row_live[NOW][prev] && pair_init[NOW][prev];
    commit_prev = SLOT_IDX_W'(prev >= 0 ? prev : (b + 1) % SLOTS);
    commit_next_valid = next >= 0;
    commit_next = SLOT_IDX_W'(next >= 0 ? next : (b + 2) % SLOTS);
    if (!commit_prev_valid && !commit_next_valid) commit_next = SLOT_IDX_W'((b + 3) % SLOTS);
    if (restart_wait > 0 && b == restart_source) begin
      if (next >= 0) $fatal(1, "tb: restart source %0d still has a column entry", b);
      commit_next = SLOT_IDX_W'(restart_entry);
      commit_next_valid = 1'b0;
      count_restart_commits++;
    end
    lowest = prev >= 0 ? 0 : m;
    taken  = new[2 * m];
    for (int e = 0; e < E; e++) begin
      count = rand_range(2) == 0 ? 0 : 1 + rand_range(T_MAX);
      foreach (taken[i]) taken[i] = 1'b0;
      for (int t = 0; t < count; t++) begin
        case (rand_range(
            8
        ))
          0: pos = 2 * m - 1;
          1: pos = m - 1;
          default: pos = lowest + rand_range(2 * m - lowest);
        endcase
        if (pos < lowest || taken[pos]) continue;
        taken[pos] = 1'b1;
        commit_flip_valid[e][t] = 1'b1;
        commit_pos[e][t] = POS_W'(pos);
        commit_element[e][t] = element_of(m, pos);
        count_own++;
        if (pos == 2 * m - 1) count_parity_only++;
        if (pos >= m) begin
          op.toggle_slot.push_back(b);
          op.toggle_row.push_back(group * E + e);
          op.toggle_col.push_back(pos - m);
          if (commit_next_valid) count_cross_next++;
          else count_cross_skipped++;
          if (restart_wait > 0 && b == restart_source) count_restart_flips++;
        end else begin
          op.toggle_slot.push_back(prev);
          op.toggle_row.push_back(pos);
          op.toggle_col.push_back(group * E + e);
          if (commit_prev_valid) count_cross_prev++;
          else count_cross_skipped++;
          if (group * E + e == m - 1 && commit_prev_valid) count_parity_only++;
        end
      end
    end
    op.commit = 1'b1;
    count_commits++;
  endtask

  // READ AND CHECK EXPECTATIONS
  bit read_expect_valid[4];
  synd_t read_expect[4][E];
  bit read_expect_known[4][E];
  int read_issue_pair[4];
  int read_issue_group[4];
  bit read_issue_valid[4];
  bit check_issue_valid[4];
  int check_issue_pair[4];
  int check_issue_t[4];
  bit check_expect_valid[4];
  bit check_expect_known[4];
  bit check_expect[4];

  // MAIN LOOP
  int seed;
  int cycles;
  longint total;
  longint watchdog;

  initial begin
    op_c op;
    int slot;
    int swap;
    int index;
    synd_t got;
    synd_t want;
    bit any;
    bit any_full;
    bit any_low;
    synd_t mask;
    int min_blocks;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    void'($urandom(seed));
    total = longint'(cycles) + CODEWORD_CYCLES;
    watchdog = total + 100;

    exp_table[0] = 1;
    for (int i = 1; i < ORDER; i++) begin
      exp_table[i] = exp_table[i-1] << 1;
      if (exp_table[i] >> GF_M != 0) exp_table[i] ^= GF_POLY;
    end
    for (int i = 1; i < ORDER; i++) begin
      if (exp_table[i] == 1) $fatal(1, "polynomial 0x%0h is not primitive", GF_POLY);
    end
    log_table[0] = 0;
    for (int i = 0; i < ORDER; i++) log_table[exp_table[i]] = i;
    codeword_phase = 1'b0;
    codeword_started = 1'b0;
    restart_wait = 0;
    codeword_slot = 0;
    codeword_group = 0;

    for (int p = 0; p < SLOTS; p++) begin
      perm[p]  = p;
      blk_m[p] = M_MAX;
      for (int copy = 0; copy < 2; copy++) begin
        col_src[copy][p] = -1;
        row_live[copy][p] = 1'b0;
        row_done[copy][p] = 1'b0;
        pair_init[copy][p] = 1'b0;
        pair_m[copy][p] = M_MAX;
        pair_t[copy][p] = 2;
      end
      for (int r = 0; r < M_MAX; r++) begin
        blk[p][r] = '0;
        row_dirty[p][r] = 1'b1;
        col_dirty[p][r] = 1'b1;
      end
    end
    for (int p = SLOTS - 1; p > 0; p--) begin
      slot = rand_range(p + 1);
      swap = perm[p];
      perm[p] = perm[slot];
      perm[slot] = swap;
    end
    for (int i = 0; i < 4; i++) begin
      read_expect_valid[i]  = 1'b0;
      read_issue_valid[i]   = 1'b0;
      check_issue_valid[i]  = 1'b0;
      check_expect_valid[i] = 1'b0;
    end

    rst_n = 1'b0;
    ingest_valid = 1'b0;
    ingest_slot = '0;
    ingest_next_slot = '0;
    ingest_first = 1'b0;
    ingest_chain_start = 1'b0;
    ingest_m_sel = '0;
    ingest_row = '0;
    ingest_data = '0;
    read_valid = 1'b0;
    read_pair = '0;
    read_first = '0;
    commit_valid = 1'b0;
    commit_pair = '0;
    commit_first = '0;
    commit_m_sel = '0;
    commit_prev = '0;
    commit_prev_valid = 1'b0;
    commit_next = '0;
    commit_next_valid = 1'b0;
    commit_flip_valid = '0;
    commit_pos = '0;
    commit_element = '0;
    check_valid = 1'b0;
    check_pair = '0;
    check_synd_en = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < total + 4; cycle++) begin
      @(negedge clk);
      index = int'(cycle % 4);

      // compare port outputs issued two and three cycles ago
      if (read_out_valid !== read_expect_valid[(index+3)%4]) begin
        $fatal(1, "cycle %0d: read valid %b, %b expected", cycle, read_out_valid,
               read_expect_valid[(index+3)%4]);
      end
      if (read_out_valid) begin
        for (int e = 0; e < E; e++) begin
          if (read_expect_known[(index+3)%4][e] && read_synd[e] !== read_expect[(index+3)%4][e]) begin
            $fatal(1, "cycle %0d: read engine %0d got %h, %h expected", cycle, e, read_synd[e],
                   read_expect[(index+3)%4][e]);
          end
        end
        count_reads++;
      end
      if (check_out_valid !== check_expect_valid[(index+2)%4]) begin
        $fatal(1, "cycle %0d: check valid %b, %b expected", cycle, check_out_valid,
               check_expect_valid[(index+2)%4]);
      end
      if (check_out_valid && check_expect_known[(index+2)%4]) begin
        if (check_nonzero !== check_expect[(index+2)%4]) begin
          $fatal(1, "cycle %0d: check nonzero %b, %b expected", cycle, check_nonzero,
                 check_expect[(index+2)%4]);
        end
        count_checks++;
        if (check_nonzero) count_check_nonzero++;
      end

      // land the operation driven LATENCY cycles ago
      if (in_flight.size() == LATENCY) land(in_flight.pop_front());
      refresh_caches();

      // every stored syndrome against the window
      for (int p = 0; p < SLOTS; p++) begin
        if (!pair_init[LANDED][p]) continue;
        for (int j = 0; j < M_MAX; j++) begin
          got  = dut.unit_synd[j][p];
          want = expected(p, j);
          if (got !== want) begin
            $fatal(1, "cycle %0d: pair %0d component %0d holds %h, %h recomputed", cycle, p, j,
                   got, want);
          end
          count_compares++;
        end
      end

      // expectations of the read and check issued one cycle ago
      read_expect_valid[index] = read_issue_valid[(index+3)%4];
      if (read_issue_valid[(index+3)%4]) begin
        for (int e = 0; e < E; e++) begin
          read_expect_known[index][e] = pair_init[LANDED][read_issue_pair[(index+3)%4]];
          read_expect[index][e] =
              expected(read_issue_pair[(index+3)%4], read_issue_group[(index+3)%4] * E + e);
        end
      end
      check_expect_valid[index] = check_issue_valid[(index+3)%4];
      if (check_issue_valid[(index+3)%4]) begin
        check_expect_known[index] = pair_init[LANDED][check_issue_pair[(index+3)%4]];
        mask = check_mask(check_issue_t[(index+3)%4]);
        any = 1'b0;
        any_full = 1'b0;
        any_low = 1'b0;
        for (int j = 0; j < M_MAX; j++) begin
          want = expected(check_issue_pair[(index+3)%4], j);
          if ((want & mask) != '0) any = 1'b1;
          if (want != '0) any_full = 1'b1;
          if ((want & check_mask(CODEWORD_T)) != '0) any_low = 1'b1;
        end
        check_expect[index] = any;
        if (check_expect_known[index] && !any && any_full) count_mask_passed++;
        if (check_expect_known[index] && any && !any_low) count_mask_failed++;
      end

      // new stimulus
      codeword_phase = cycle >= longint'(cycles);
      if (cycle < total) begin
        op = make_beat();
        apply_control(NOW, op);
        drive_commit(op);
      end else begin
        op = new();
        commit_valid = 1'b0;
      end
      ingest_valid = op.beat;
      if (op.beat) begin
        ingest_slot = SLOT_IDX_W'(op.slot);
        ingest_next_slot = SLOT_IDX_W'(op.next_slot);
        ingest_first = op.first;
        ingest_chain_start = op.chain_start;
        ingest_m_sel = M_SEL_W'(op.m_sel);
        ingest_row = ROW_W'(op.row);
        ingest_data = op.data;
      end
      in_flight.push_back(op);

      read_issue_valid[index] = cycle < total && rand_range(2) == 0;
      read_valid = read_issue_valid[index];
      if (read_valid) begin
        read_issue_pair[index] = rand_range(SLOTS);
        read_issue_group[index] = rand_range(GROUPS);
        read_pair = SLOT_IDX_W'(read_issue_pair[index]);
        read_first = ROW_W'(read_issue_group[index] * E);
      end
      check_issue_valid[index] = cycle < total && rand_range(3) == 0;
      check_valid = check_issue_valid[index];
      if (check_valid) begin
        check_issue_pair[index] = rand_range(SLOTS);
        check_issue_t[index] = pair_t[NOW][check_issue_pair[index]];
        if (codeword_started && rand_range(2) == 0) begin
          check_issue_pair[index] = codeword_slot;
          check_issue_t[index] = 2 + rand_range(T_MAX - 1);
        end
        check_pair = SLOT_IDX_W'(check_issue_pair[index]);
        for (int s = 0; s < NUM_S; s++) check_synd_en[s] = s < check_issue_t[index];
      end
    end

    $display("beats %0d chains %0d commits %0d flips %0d cross next %0d prev %0d skipped %0d",
             count_beats, count_chains, count_commits, count_own, count_cross_next,
             count_cross_prev, count_cross_skipped);
    min_blocks = count_blocks[0];
    for (int v = 0; v < M_NUM; v++) begin
      $display("m %0d: %0d blocks", m_of(v), count_blocks[v]);
      if (count_blocks[v] < min_blocks) min_blocks = count_blocks[v];
    end
    $display("parity-only %0d compares %0d reads %0d checks %0d (nonzero %0d)", count_parity_only,
             count_compares, count_reads, count_checks, count_check_nonzero);
    $display("restart crossings %0d in %0d commits", count_restart_flips, count_restart_commits);
    $display("codewords %0d checks passed by the mask %0d failed above S_3 %0d", count_codewords,
             count_mask_passed, count_mask_failed);
    if (count_chains < 2 || count_cross_next == 0 || count_cross_prev == 0
        || count_cross_skipped == 0 || count_parity_only == 0 || count_reads == 0
        || count_checks == 0 || count_check_nonzero == 0 || count_check_nonzero == count_checks
        || count_codewords == 0 || count_mask_passed == 0 || count_mask_failed == 0
        || count_restart_flips == 0
        || min_blocks == 0) begin
      $fatal(1, "stimulus missed a case, raise +cycles");
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  longint watchdog_count;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > watchdog + 100) $fatal(1, "watchdog expired");
  end

  initial watchdog_count = 0;

endmodule
