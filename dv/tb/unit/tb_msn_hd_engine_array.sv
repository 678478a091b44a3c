// Unit testbench of the HD engine array against a window model.
module tb_msn_hd_engine_array;
  import msn_pkg::*;

  localparam int E = 16;
  localparam int PAIRS = 10;
  localparam int SLOTS = 9;
  localparam int M_NUM = 5;
  localparam int M_STEP = 64;
  localparam int PAIR_ID_W = $clog2(PAIRS);
  localparam int SLOT_ID_W = $clog2(SLOTS);
  localparam int POS_W = ROW_W + 1;
  localparam int M_SEL_W = $clog2(M_NUM);
  localparam int L_D = 16;  // issue to commit
  localparam int READ_DELAY = 2;  // store read request to syndromes
  localparam int FIELD = 1 << GF_M;
  localparam int ORDER = FIELD - 1;
  localparam int RING = 16;  // blocks held by the model
  localparam int BM_LEN = 2 * T_MAX + 1;

  typedef logic [SYND_W-1:0] synd_t;
  typedef int pos_list_t[$];

  typedef enum int {
    DECODE_OK,
    FAIL_DEGREE,
    FAIL_ROOTS,
    FAIL_COUNT,
    FAIL_ZERO_COLUMN
  } decode_e;

  localparam int RUN_ORDER = 0;
  localparam int RUN_RANDOM = 1;
  localparam int RUN_DIRECTED = 2;

  typedef enum int {
    KEPT,
    AGREED,
    DOUBLED,
    DROP_OTHER,
    DROP_COUNT
  } verdict_e;

  // REFERENCE FIELD
  // Built from the polynomial by repeated multiplication by alpha, shared with nothing in rtl/.
  int exp_table[2*ORDER];
  int log_table[FIELD];
  synd_t bit_synd_table[ORDER];  // syndrome of one bit of exponent e, parity included

  function automatic int fmul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic int fdiv(int a, int b);
    if (a == 0) return 0;
    return exp_table[(log_table[a]+ORDER-log_table[b])%ORDER];
  endfunction

  function automatic int alpha(longint k);
    return exp_table[int'(k%longint'(ORDER))];
  endfunction

  function automatic synd_t bit_synd(int exponent);
    synd_t value;
    value = '0;
    value[SYND_W-1] = 1'b1;
    if (exponent >= 0) value = bit_synd_table[exponent];
    return value;
  endfunction

  function automatic void build_field();
    exp_table[0] = 1;
    for (int i = 1; i < 2 * ORDER; i++) begin
      exp_table[i] = exp_table[i-1] << 1;
      if ((exp_table[i] >> GF_M) != 0) exp_table[i] ^= int'(GF_POLY);
    end
    log_table[0] = -1;
    for (int i = 0; i < ORDER; i++) log_table[exp_table[i]] = i;
    for (int i = 1; i < ORDER; i++) begin
      if (exp_table[i] == 1) $fatal(1, "field polynomial is not primitive");
    end
    for (int e = 0; e < ORDER; e++) begin
      bit_synd_table[e] = '0;
      bit_synd_table[e][SYND_W-1] = 1'b1;
      for (int s = 0; s < T_MAX; s++) begin
        bit_synd_table[e][s*GF_M+:GF_M] = GF_M'(alpha((2 * s + 1) * e));
      end
    end
  endfunction

  // GENERATOR POLYNOMIALS
  // Products of the minimal polynomials of alpha, alpha^3, ... alpha^(2t-1), from the cyclotomic
  // cosets.
  logic [BCH_PAR_MAX:0] generator[T_MAX+1];

  function automatic logic [BCH_PAR_MAX:0] minimal_poly(int i);
    int coef[GF_M+1];
    int degree;
    int c;
    logic [BCH_PAR_MAX:0] result;
    coef = '{default: 0};
    coef[0] = 1;
    degree = 0;
    c = i;
    do begin
      // multiply by (x + alpha^c)
      for (int k = degree + 1; k >= 1; k--) coef[k] = coef[k-1] ^ fmul(coef[k], alpha(c));
      coef[0] = fmul(coef[0], alpha(c));
      degree++;
      c = (2 * c) % ORDER;
    end while (c != i);
    result = '0;
    for (int k = 0; k <= degree; k++) begin
      if (coef[k] > 1) $fatal(1, "minimal polynomial of alpha^%0d is not binary", i);
      result[k] = coef[k][0];
    end
    return result;
  endfunction

  function automatic void build_generators();
    logic [BCH_PAR_MAX:0] product;
    logic [BCH_PAR_MAX:0] factor;
    logic [BCH_PAR_MAX:0] next;
    product = 1;
    for (int t = 1; t <= T_MAX; t++) begin
      factor = minimal_poly(2 * t - 1);
      next   = '0;
      for (int a = 0; a <= BCH_PAR_MAX; a++) begin
        if (factor[a]) next ^= product << a;
      end
      product = next;
      generator[t] = product;
    end
  endfunction

  // DUT
  logic                                          clk;
  logic                                          rst_n;
  logic                                          flush;
  logic                                          issue_valid;
  logic   [PAIR_ID_W-1:0]                        issue_pair;
  logic   [PAIR_ID_W-1:0]                        issue_prev;
  logic                                          issue_prev_valid;
  logic   [PAIR_ID_W-1:0]                        issue_next;
  logic                                          issue_next_valid;
  logic   [SLOT_ID_W-1:0]                        issue_slot;
  logic   [SLOT_ID_W-1:0]                        issue_prev_slot;
  logic   [    ROW_W-1:0]                        issue_first;
  m_sel_e                                        issue_m_sel;
  t_sel_e                                        issue_t_sel;
  logic                                          issue_zero_column;
  logic                                          issue_final_column;
  logic                                          ingest_valid;
  logic   [PAIR_ID_W-1:0]                        ingest_slot;
  logic   [PAIR_ID_W-1:0]                        ingest_next_slot;
  logic                                          ingest_first;
  logic                                          ingest_chain_start;
  logic   [  M_SEL_W-1:0]                        ingest_m_sel;
  logic   [    ROW_W-1:0]                        ingest_row;
  logic   [   BEAT_W-1:0]                        ingest_data;
  logic                                          synd_valid;
  logic   [        E-1:0][SYND_W-1:0]            synd;
  logic                                          commit_valid;
  logic   [PAIR_ID_W-1:0]                        commit_pair;
  logic   [PAIR_ID_W-1:0]                        commit_prev;
  logic                                          commit_prev_valid;
  logic   [PAIR_ID_W-1:0]                        commit_next;
  logic                                          commit_next_valid;
  logic   [SLOT_ID_W-1:0]                        commit_slot;
  logic   [SLOT_ID_W-1:0]                        commit_prev_slot;
  logic   [    ROW_W-1:0]                        commit_first;
  m_sel_e                                        commit_m_sel;
  logic   [        E-1:0][ T_MAX-1:0]            commit_flip_valid;
  logic   [        E-1:0][ T_MAX-1:0][POS_W-1:0] commit_pos;
  logic   [        E-1:0][ T_MAX-1:0][ GF_M-1:0] commit_element;
  logic   [CNT_ADD_W-1:0]                        drop_count;
  logic                                          check_out_valid;
  logic                                          check_nonzero;

  msn_hd_syndrome_store #(
      .GF_M     (GF_M),
      .GF_POLY  (int'(GF_POLY)),
      .M_MAX    (M_MAX),
      .M_NUM    (M_NUM),
      .M_STEP   (M_STEP),
      .E        (E),
      .T_MAX    (T_MAX),
      .SLOTS    (PAIRS),
      .BEAT_ROWS(BEAT_ROWS_MAX),
      .BEAT_W   (BEAT_W)
  ) u_store (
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
      .i_read_valid        (issue_valid),
      .i_read_pair         (issue_pair),
      .i_read_first        (issue_first),
      .o_read_valid        (synd_valid),
      .o_read_synd         (synd),
      .i_commit_valid      (commit_valid),
      .i_commit_pair       (commit_pair),
      .i_commit_first      (commit_first),
      .i_commit_m_sel      (M_SEL_W'(commit_m_sel)),
      .i_commit_prev       (commit_prev),
      .i_commit_prev_valid (commit_prev_valid),
      .i_commit_next       (commit_next),
      .i_commit_next_valid (commit_next_valid),
      .i_commit_flip_valid (commit_flip_valid),
      .i_commit_pos        (commit_pos),
      .i_commit_element    (commit_element),
      .i_check_valid       (1'b0),
      .i_check_pair        ('0),
      .i_check_synd_en     ('1),
      .o_check_valid       (check_out_valid),
      .o_check_nonzero     (check_nonzero)
  );

  msn_hd_engine_array #(
      .E    (E),
      .PAIRS(PAIRS),
      .SLOTS(SLOTS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_flush             (flush),
      .i_issue_valid       (issue_valid),
      .i_issue_pair        (issue_pair),
      .i_issue_prev        (issue_prev),
      .i_issue_prev_valid  (issue_prev_valid),
      .i_issue_next        (issue_next),
      .i_issue_next_valid  (issue_next_valid),
      .i_issue_slot        (issue_slot),
      .i_issue_prev_slot   (issue_prev_slot),
      .i_issue_first       (issue_first),
      .i_issue_m_sel       (issue_m_sel),
      .i_issue_t_sel       (issue_t_sel),
      .i_issue_zero_column (issue_zero_column),
      .i_issue_final_column(issue_final_column),
      .i_synd_valid        (synd_valid),
      .i_synd              (synd),
      .o_commit_valid      (commit_valid),
      .o_commit_pair       (commit_pair),
      .o_commit_prev       (commit_prev),
      .o_commit_prev_valid (commit_prev_valid),
      .o_commit_next       (commit_next),
      .o_commit_next_valid (commit_next_valid),
      .o_commit_slot       (commit_slot),
      .o_commit_prev_slot  (commit_prev_slot),
      .o_commit_first      (commit_first),
      .o_commit_m_sel      (commit_m_sel),
      .o_commit_flip_valid (commit_flip_valid),
      .o_commit_pos        (commit_pos),
      .o_commit_element    (commit_element),
      .o_drop_count        (drop_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // WINDOW MODEL
  // Block g sits at ring index g % RING. Bits are the received block with every committed flip.
  logic   [M_MAX-1:0] cur      [RING] [M_MAX];
  logic   [M_MAX-1:0] code     [RING] [M_MAX];
  longint             blk_id   [RING];
  int                 blk_m    [RING];
  int                 blk_t    [RING];
  bit                 blk_start[RING];
  bit                 row_dirty[RING] [M_MAX];
  bit                 col_dirty[RING] [M_MAX];
  synd_t              row_cache[RING] [M_MAX];
  synd_t              col_cache[RING] [M_MAX];

  function automatic int ring(longint g);
    return int'(g % RING);
  endfunction

  function automatic int m_sel_of(int m);
    return (m - M_MIN) / M_STEP;
  endfunction

  function automatic int rows_of(int m);
    int rows;
    rows = 1;
    for (int k = 1; k <= BEAT_ROWS_MAX; k++) if (k * m <= BEAT_W && m % k == 0) rows = k;
    return rows;
  endfunction

  function automatic void toggle(longint g, int row, int col);
    int x;
    x = ring(g);
    if (blk_id[x] != g) $fatal(1, "block %0d left the model ring", g);
    cur[x][row][col] ^= 1'b1;
    row_dirty[x][row] = 1'b1;
    col_dirty[x][col] = 1'b1;
  endfunction

  // Row syndromes take the row as the row half, column syndromes the column as the column half.
  function automatic void refresh(longint g);
    int x;
    int m;
    x = ring(g);
    m = blk_m[x];
    for (int r = 0; r < m; r++) begin
      if (!row_dirty[x][r]) continue;
      row_cache[x][r] = '0;
      for (int c = 0; c < m; c++) if (cur[x][r][c]) row_cache[x][r] ^= bit_synd(m - 2 - c);
      row_dirty[x][r] = 1'b0;
    end
    for (int c = 0; c < m; c++) begin
      if (!col_dirty[x][c]) continue;
      col_cache[x][c] = '0;
      for (int r = 0; r < m; r++) if (cur[x][r][c]) col_cache[x][c] ^= bit_synd(2 * m - 2 - r);
      col_dirty[x][c] = 1'b0;
    end
  endfunction

  // Component j of the pair whose row block is g.
  function automatic synd_t comp_synd(longint g, int j);
    synd_t value;
    refresh(g);
    value = row_cache[ring(g)][j];
    if (!blk_start[ring(g)]) begin
      refresh(g - 1);
      value ^= col_cache[ring(g-1)][j];
    end
    return value;
  endfunction

  function automatic pos_list_t comp_errors(longint g, int j);
    pos_list_t errors;
    int x;
    int w;
    int m;
    x = ring(g);
    m = blk_m[x];
    errors = {};
    if (!blk_start[x]) begin
      w = ring(g - 1);
      for (int r = 0; r < m; r++) if (cur[w][r][j] != code[w][r][j]) errors.push_back(r);
    end
    for (int c = 0; c < m; c++) if (cur[x][j][c] != code[x][j][c]) errors.push_back(m + c);
    return errors;
  endfunction

  // ENCODER
  // Systematic rows: bit s of a component is the coefficient of x^(2m-2-s), the last bit is the
  // extended parity.
  function automatic void encode_block(longint g, int m, int t, bit start);
    int x;
    int w;
    int p;
    int deg;
    logic [BCH_PAR_MAX-1:0] rem;
    logic [BCH_PAR_MAX-1:0] taps;
    logic [31:0] word;
    bit b;
    bit parity;
    x = ring(g);
    w = start ? 0 : ring(g - 1);
    p = 10 * t + 1;
    deg = 10 * t;
    taps = generator[t][BCH_PAR_MAX-1:0];
    blk_id[x] = g;
    blk_m[x] = m;
    blk_t[x] = t;
    blk_start[x] = start;
    for (int r = 0; r < M_MAX; r++) begin
      code[x][r] = '0;
      row_dirty[x][r] = 1'b1;
      col_dirty[x][r] = 1'b1;
    end
    for (int j = 0; j < m; j++) begin
      rem = '0;
      parity = 1'b0;
      for (int s = 0; s < 2 * m - p; s++) begin
        if (s < m) begin
          b = start ? 1'b0 : code[w][s][j];
        end else begin
          if ((s - m) % 32 == 0) word = $urandom();
          b = word[(s-m)%32];
          code[x][j][s-m] = b;
        end
        parity ^= b;
        if (b ^ rem[deg-1]) rem = ((rem << 1) ^ taps) & ((BCH_PAR_MAX'(1) << deg) - 1);
        else rem = (rem << 1) & ((BCH_PAR_MAX'(1) << deg) - 1);
      end
      for (int d = 0; d < deg; d++) begin
        code[x][j][m-2-d] = rem[d];
        parity ^= rem[d];
      end
      code[x][j][m-1] = parity;
    end
    for (int r = 0; r < M_MAX; r++) cur[x][r] = code[x][r];
  endfunction

  // The transmitted components, since the previous block already carries its errors.
  function automatic void check_codeword(longint g);
    synd_t value;
    int x;
    int w;
    int m;
    int t;
    x = ring(g);
    w = blk_start[x] ? 0 : ring(g - 1);
    m = blk_m[x];
    t = blk_t[x];
    for (int j = 0; j < m; j++) begin
      value = '0;
      for (int r = 0; r < m; r++) begin
        if (!blk_start[x] && code[w][r][j]) value ^= bit_synd(2 * m - 2 - r);
        if (code[x][j][r]) value ^= bit_synd(m - 2 - r);
      end
      if (value[SYND_W-1] != 1'b0) $fatal(1, "block %0d component %0d: odd codeword", g, j);
      for (int s = 0; s < t; s++) begin
        if (value[s*GF_M+:GF_M] != '0) begin
          $fatal(1, "block %0d component %0d: encoder left S%0d nonzero", g, j, 2 * s + 1);
        end
      end
    end
  endfunction

  // REFERENCE DECODER
  // Berlekamp-Massey for the locator, then every position of the shortened component is tried.
  function automatic decode_e ref_decode(synd_t value, int m, int t, bit zero_column,
                                         output pos_list_t pos);
    int s[BM_LEN];
    int c[BM_LEN];
    int b[BM_LEN];
    int saved[BM_LEN];
    int len;
    int shift;
    int b_lead;
    int d;
    int coef;
    int acc;
    int flip;
    pos = {};
    s   = '{default: 0};
    for (int k = 0; k < T_MAX; k++) s[2*k+1] = int'(value[k*GF_M+:GF_M]);
    for (int k = 2; k < BM_LEN; k += 2) s[k] = fmul(s[k/2], s[k/2]);
    c = '{default: 0};
    b = '{default: 0};
    c[0] = 1;
    b[0] = 1;
    len = 0;
    shift = 1;
    b_lead = 1;
    for (int n = 0; n < 2 * t; n++) begin
      d = s[n+1];
      for (int i = 1; i <= len; i++) d ^= fmul(c[i], s[n+1-i]);
      if (d == 0) begin
        shift++;
      end else begin
        saved = c;
        coef  = fdiv(d, b_lead);
        for (int i = 0; i + shift < BM_LEN; i++) c[i+shift] ^= fmul(coef, b[i]);
        if (2 * len <= n) begin
          len = n + 1 - len;
          b = saved;
          b_lead = d;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    if (len > t) return FAIL_DEGREE;
    for (int ex = 0; ex <= 2 * m - 2; ex++) begin
      acc = c[0];
      for (int i = 1; i <= len; i++) begin
        if (c[i] != 0) acc ^= exp_table[(log_table[c[i]]+i*(ORDER-ex))%ORDER];
      end
      if (acc == 0) pos.push_back(2 * m - 2 - ex);
    end
    if (pos.size() != len) return FAIL_ROOTS;
    flip = int'(value[SYND_W-1]) ^ (len % 2);
    if (len + flip > t) return FAIL_COUNT;
    if (flip != 0) pos.push_back(2 * m - 1);
    pos.sort();
    if (zero_column && pos.size() > 0 && pos[0] < m) return FAIL_ZERO_COLUMN;
    return DECODE_OK;
  endfunction

  function automatic bit same_list(pos_list_t a, pos_list_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // SLOTS
  // A slot decodes components group * E to group * E + E - 1 of the pair whose row block is block.
  class slot_c;
    int        id;
    string     label;
    longint    issue_cycle;
    longint    block;
    int        group;
    int        m;
    int        t;
    bit        final_column;
    bit        zero_column;
    int        run;
    bit        abandoned;
    synd_t     synd         [E];
    decode_e   result       [E];
    pos_list_t found        [E];
    pos_list_t recorded     [E];
    pos_list_t flips        [E];
    verdict_e  verdict      [E];
    int        drops;
    bit        done;
  endclass

  typedef struct {
    bit     valid;
    longint block;
    int     group;
    bit     final_column;
    string  label;
    int     run;
  } request_t;

  typedef struct {
    longint cycle;
    longint block;
    int     row;
    int     col;
  } flip_event_t;

  typedef struct {
    bit                valid;
    longint            block;
    bit                first;
    bit                chain_start;
    int                row;
    logic [BEAT_W-1:0] data;
  } beat_t;

  request_t    plan            [$];
  beat_t       beats           [$];
  slot_c       in_flight       [$];
  slot_c       reads           [$];
  slot_c       slots_by_label  [string];
  flip_event_t history         [$];
  longint      cycle;
  int          slot_count;
  bit          flush_now;

  // STATISTICS
  int          count_decodes;
  int          count_flips;
  int          count_fail      [5];  // by decode_e
  int          count_agree;
  int          count_partial;
  int          count_other;
  int          count_count;
  int          count_discard;
  int          count_with_flips[3];  // by run
  int          count_run_drops [3];
  int          count_abandoned;
  int          count_known;
  int          count_searched;

  // ISSUE
  function automatic slot_c make_slot(request_t req);
    slot_c s;
    int x;
    pos_list_t errors;
    s = new();
    x = ring(req.block);
    s.id = slot_count++;
    s.label = req.label;
    s.issue_cycle = cycle;
    s.block = req.block;
    s.group = req.group;
    s.m = blk_m[x];
    s.t = blk_t[x];
    s.final_column = req.final_column;
    s.zero_column = blk_start[x];
    s.run = req.run;
    s.abandoned = 1'b0;
    s.drops = 0;
    s.done = 1'b0;
    for (int e = 0; e < E; e++) begin
      s.synd[e]  = comp_synd(req.block, req.group * E + e);
      s.found[e] = {};
      if (s.synd[e] == '0) begin
        s.result[e] = DECODE_OK;
      end else begin
        s.result[e] = ref_decode(s.synd[e], s.m, s.t, s.zero_column, s.found[e]);
        // The transmitted block gives the error pattern, which settles every case up to t + 1.
        errors = comp_errors(req.block, req.group * E + e);
        if (errors.size() <= s.t) begin
          if (s.result[e] != DECODE_OK || !same_list(s.found[e], errors)) begin
            $fatal(1, "reference decoder missed a pattern of %0d errors", errors.size());
          end
          count_known++;
        end else if (errors.size() == s.t + 1) begin
          if (s.result[e] == DECODE_OK) $fatal(1, "reference decoder accepted t + 1 errors");
          count_known++;
        end else begin
          count_searched++;
        end
      end
    end
    if (req.label != "") slots_by_label[req.label] = s;
    return s;
  endfunction

  task automatic drive_issue(slot_c s);
    int x;
    x = ring(s.block);
    issue_valid = 1'b1;
    issue_pair = PAIR_ID_W'(s.block % PAIRS);
    issue_prev = PAIR_ID_W'((s.block + PAIRS - 1) % PAIRS);
    issue_prev_valid = !s.zero_column;
    issue_next = PAIR_ID_W'((s.block + 1) % PAIRS);
    issue_next_valid = 1'b1;
    issue_slot = SLOT_ID_W'(s.block % SLOTS);
    issue_prev_slot = SLOT_ID_W'((s.block + SLOTS - 1) % SLOTS);
    issue_first = ROW_W'(s.group * E);
    issue_m_sel = m_sel_e'(m_sel_of(s.m));
    issue_t_sel = t_sel_e'(s.t - T_MIN);
    issue_zero_column = s.zero_column;
    issue_final_column = s.final_column;
    if (blk_id[x] != s.block) $fatal(1, "issue of a block the model no longer holds");
  endtask

  // COMMIT MODEL
  function automatic pos_list_t recorded_in(slot_c s, int j);
    pos_list_t rec;
    rec = {};
    foreach (history[h]) begin
      if (history[h].cycle < s.issue_cycle || history[h].cycle >= cycle) continue;
      if (history[h].block == s.block && history[h].row == j) begin
        rec.push_back(s.m + history[h].col);
      end else if (!s.zero_column && history[h].block == s.block - 1 && history[h].col == j) begin
        rec.push_back(history[h].row);
      end
    end
    return rec;
  endfunction

  // More than two recordings drop the decode, and two at one position leave every position to
  // commit. Otherwise every recorded position must be one of the decode's own, and those
  // positions are left out.
  function automatic verdict_e conflict_verdict(pos_list_t found, pos_list_t recorded,
                                                output pos_list_t changed);
    bit own;
    changed = {};
    if (recorded.size() > 2) return DROP_COUNT;
    if (recorded.size() == 2 && recorded[0] == recorded[1]) return DOUBLED;
    foreach (recorded[k]) begin
      own = 1'b0;
      foreach (found[i]) if (found[i] == recorded[k]) own = 1'b1;
      if (!own) return DROP_OTHER;
      changed.push_back(recorded[k]);
    end
    return (recorded.size() == 0) ? KEPT : AGREED;
  endfunction

  function automatic void model_commit(slot_c s);
    bit skip;
    pos_list_t changed;
    for (int e = 0; e < E; e++) begin
      s.recorded[e] = recorded_in(s, s.group * E + e);
      s.flips[e] = {};
      s.verdict[e] = KEPT;
      if (s.result[e] != DECODE_OK) begin
        count_fail[int'(s.result[e])]++;
        continue;
      end
      s.verdict[e] = conflict_verdict(s.found[e], s.recorded[e], changed);
      if (s.found[e].size() > 0) begin
        count_decodes++;
        count_with_flips[s.run]++;
      end
      if (s.verdict[e] == DROP_OTHER || s.verdict[e] == DROP_COUNT) begin
        if (s.found[e].size() > 0) begin
          s.drops++;
          if (s.verdict[e] == DROP_OTHER) count_other++;
          else count_count++;
          count_run_drops[s.run]++;
        end
        continue;
      end
      if (s.verdict[e] == AGREED) begin
        count_agree++;
        if (changed.size() < s.found[e].size()) count_partial++;
      end
      for (int i = 0; i < s.found[e].size(); i++) begin
        skip = 1'b0;
        foreach (changed[k]) if (changed[k] == s.found[e][i]) skip = 1'b1;
        if (skip) continue;
        if (s.final_column && s.found[e][i] < s.m) count_discard++;
        else s.flips[e].push_back(s.found[e][i]);
      end
    end
  endfunction

  function automatic void apply_commit(slot_c s);
    flip_event_t event_r;
    int j;
    for (int e = 0; e < E; e++) begin
      j = s.group * E + e;
      for (int i = 0; i < s.flips[e].size(); i++) begin
        event_r.cycle = cycle;
        if (s.flips[e][i] >= s.m) begin
          event_r.block = s.block;
          event_r.row   = j;
          event_r.col   = s.flips[e][i] - s.m;
        end else begin
          event_r.block = s.block - 1;
          event_r.row   = s.flips[e][i];
          event_r.col   = j;
        end
        toggle(event_r.block, event_r.row, event_r.col);
        history.push_back(event_r);
        count_flips++;
      end
    end
    s.done = 1'b1;
    while (history.size() > 0 && history[0].cycle < cycle - 2 * L_D) void'(history.pop_front());
  endfunction

  function automatic void check_commit(slot_c s);
    pos_list_t got;
    string where;
    where = $sformatf("cycle %0d slot %0d (%s, block %0d group %0d)", cycle, s.id, s.label, s.block,
                      s.group);
    if (commit_pair != PAIR_ID_W'(s.block % PAIRS) || commit_first != ROW_W'(s.group * E)
        || commit_next != PAIR_ID_W'((s.block + 1) % PAIRS) || !commit_next_valid
        || commit_prev != PAIR_ID_W'((s.block + PAIRS - 1) % PAIRS)
        || commit_prev_valid != (!s.zero_column && !s.final_column)
        || commit_slot != SLOT_ID_W'(s.block % SLOTS)
        || commit_prev_slot != SLOT_ID_W'((s.block + SLOTS - 1) % SLOTS)
        || int'(commit_m_sel) != m_sel_of(
            s.m
        )) begin
      $fatal(1, "%s: commit sideband differs from the issue", where);
    end
    for (int e = 0; e < E; e++) begin
      got = {};
      for (int t = 0; t < T_MAX; t++) begin
        if (commit_flip_valid[e][t]) got.push_back(int'(commit_pos[e][t]));
        if (commit_flip_valid[e][t] && int'(commit_element[e][t]) != ((int'(commit_pos[e][t])
            == 2 * s.m - 1) ? 0 : alpha(longint'(2 * s.m - 2 - int'(commit_pos[e][t]))))) begin
          $fatal(1, "%s lane %0d: element %h of position %0d", where, e, commit_element[e][t],
                 commit_pos[e][t]);
        end
      end
      got.sort();
      if (!same_list(got, s.flips[e])) begin
        $fatal(1, "%s lane %0d: flips %p, expected %p (found %p, %s, recorded %p)", where, e, got,
               s.flips[e], s.found[e], s.result[e].name(), s.recorded[e]);
      end
    end
    if (int'(drop_count) != s.drops) begin
      $fatal(1, "%s: drop count %0d, expected %0d", where, drop_count, s.drops);
    end
  endfunction

  // CYCLE
  task automatic step();
    request_t req;
    beat_t beat;
    slot_c s;
    slot_c issued;

    @(negedge clk);

    // syndromes read two cycles ago
    if (reads.size() > 0 && reads[0].issue_cycle + READ_DELAY == cycle) begin
      s = reads.pop_front();
      if (!synd_valid) $fatal(1, "cycle %0d: no syndromes for slot %0d", cycle, s.id);
      for (int e = 0; e < E; e++) begin
        if (synd[e] !== s.synd[e]) begin
          $fatal(1, "cycle %0d slot %0d lane %0d: store read %h, recomputed %h", cycle, s.id, e,
                 synd[e], s.synd[e]);
        end
      end
    end else if (synd_valid) begin
      $fatal(1, "cycle %0d: syndromes without a read", cycle);
    end

    // issue of this cycle, against the window before this cycle's commit
    issued = null;
    if (plan.size() > 0) begin
      req = plan.pop_front();
      if (req.valid) issued = make_slot(req);
    end

    // commit of this cycle
    while (in_flight.size() > 0 && in_flight[0].abandoned
           && in_flight[0].issue_cycle + L_D <= cycle) begin
      void'(in_flight.pop_front());
    end
    if (in_flight.size() > 0 && in_flight[0].issue_cycle + L_D == cycle) begin
      s = in_flight.pop_front();
      if (!commit_valid) $fatal(1, "cycle %0d: commit of slot %0d missing", cycle, s.id);
      model_commit(s);
      check_commit(s);
      apply_commit(s);
    end else if (commit_valid) begin
      $fatal(1, "cycle %0d: commit without a slot", cycle);
    end

    // drive
    flush = flush_now;
    if (flush_now) begin
      foreach (in_flight[i]) begin
        if (!in_flight[i].abandoned) count_abandoned++;
        in_flight[i].abandoned = 1'b1;
      end
      if (issued != null) $fatal(1, "the testbench issued in a flush cycle");
      flush_now = 1'b0;
    end
    issue_valid = 1'b0;
    if (issued != null) begin
      drive_issue(issued);
      in_flight.push_back(issued);
      reads.push_back(issued);
    end
    ingest_valid = 1'b0;
    if (beats.size() > 0) begin
      beat = beats.pop_front();
      if (beat.valid) begin
        ingest_valid = 1'b1;
        ingest_slot = PAIR_ID_W'(beat.block % PAIRS);
        ingest_next_slot = PAIR_ID_W'((beat.block + 1) % PAIRS);
        ingest_first = beat.first;
        ingest_chain_start = beat.chain_start;
        ingest_m_sel = M_SEL_W'(m_sel_of(blk_m[ring(beat.block)]));
        ingest_row = ROW_W'(beat.row);
        ingest_data = beat.data;
      end
    end
    cycle++;
  endtask

  // BLOCKS
  function automatic void queue_block(longint g, int gap_percent);
    beat_t beat;
    int x;
    int m;
    int rows;
    x = ring(g);
    m = blk_m[x];
    rows = rows_of(m);
    for (int r = 0; r < m; r += rows) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        beat.valid = 1'b0;
        beats.push_back(beat);
      end
      beat.valid = 1'b1;
      beat.block = g;
      beat.first = r == 0;
      beat.chain_start = blk_start[x];
      beat.row = r;
      beat.data = '0;
      for (int k = 0; k < rows; k++) begin
        for (int c = 0; c < m; c++) beat.data[k*m+c] = cur[x][r+k][c];
      end
      beats.push_back(beat);
    end
  endfunction

  function automatic void new_block(longint g, int m, int t, bit start, int errors);
    int x;
    x = ring(g);
    encode_block(g, m, t, start);
    check_codeword(g);
    for (int i = 0; i < errors; i++) toggle(g, $urandom_range(m - 1), $urandom_range(m - 1));
  endfunction

  task automatic wait_beats();
    while (beats.size() > 0) step();
  endtask

  task automatic wait_plan();
    while (plan.size() > 0) step();
  endtask

  task automatic drain();
    repeat (L_D + 4) step();
    if (in_flight.size() != 0) $fatal(1, "slots still in flight after the drain");
  endtask

  function automatic void plan_idle(int n);
    request_t req;
    req.valid = 1'b0;
    req.label = "";
    repeat (n) plan.push_back(req);
  endfunction

  function automatic void plan_slot(longint g, int group, bit final_column, string label, int run);
    request_t req;
    req.valid = 1'b1;
    req.block = g;
    req.group = group;
    req.final_column = final_column;
    req.label = label;
    req.run = run;
    plan.push_back(req);
  endfunction

  // DIRECTED CASES
  // Completes a weight-6 codeword of the t = 2 code from four known positions.
  function automatic bit complete_codeword(int m, pos_list_t known, output int x, output int y);
    int s1;
    int s3;
    int vx;
    int vy;
    int ey;
    bit used;
    s1 = 0;
    s3 = 0;
    foreach (known[i]) begin
      s1 ^= alpha(2 * m - 2 - known[i]);
      s3 ^= alpha(3 * (2 * m - 2 - known[i]));
    end
    for (x = 0; x <= 2 * m - 2; x++) begin
      used = 1'b0;
      foreach (known[i]) if (known[i] == x) used = 1'b1;
      if (used) continue;
      vx = alpha(2 * m - 2 - x);
      vy = s1 ^ vx;
      if (vy == 0) continue;
      ey = log_table[vy];
      if (ey > 2 * m - 2) continue;
      y = 2 * m - 2 - ey;
      if (y == x) continue;
      foreach (known[i]) if (known[i] == y) used = 1'b1;
      if (used) continue;
      if ((fmul(fmul(vx, vx), vx) ^ fmul(fmul(vy, vy), vy)) == s3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Flips the received bit at position s of component j of the pair with row block g.
  function automatic void error_at(longint g, int j, int s);
    int m;
    m = blk_m[ring(g)];
    if (s >= m) toggle(g, j, s - m);
    else toggle(g - 1, s, j);
  endfunction

  function automatic bit bit_fixed(longint g, int row, int col);
    return cur[ring(g)][row][col] == code[ring(g)][row][col];
  endfunction

  function automatic void expect_lane(string label, int lane, verdict_e verdict, int flips);
    slot_c s;
    if (!slots_by_label.exists(label)) $fatal(1, "directed slot %s never issued", label);
    s = slots_by_label[label];
    if (s.verdict[lane] != verdict || s.flips[lane].size() != flips) begin
      $fatal(1, "directed %s lane %0d: verdict %s with %0d flips, expected %s with %0d", label,
             lane, s.verdict[lane].name(), s.flips[lane].size(), verdict.name(), flips);
    end
  endfunction

  longint next_block;

  task automatic directed_cases();
    longint g0;
    int m;
    int x;
    int y;
    int x2;
    int y2;
    pos_list_t known;
    slot_c s;
    int lane_count;
    int lane_zero;
    int fixed_list[18][4];

    m  = M_MIN;
    g0 = next_block;
    next_block += 4;
    for (int b = 0; b < 4; b++) new_block(g0 + b, m, 2, b == 0, 0);

    // row and column claim one bit, in neighbouring slots both ways (A, B), the second read in
    // the commit cycle of the first (C) and one cycle later (D)
    // The second decode of A, B and C has one more error of its own, which it commits alone.
    toggle(g0 + 1, 5, 37);
    toggle(g0 + 2, 37, 200);
    toggle(g0 + 1, 40, 70);
    toggle(g0 + 1, 40, 9);
    toggle(g0 + 1, 100, 190);
    toggle(g0 + 2, 190, 3);
    toggle(g0 + 1, 130, 150);
    // one component decoded twice, the first with its column half discarded, in neighbouring
    // slots (J) and 8 cycles apart (K)
    toggle(g0 + 1, 60, 230);
    toggle(g0 + 2, 230, 11);
    toggle(g0 + 1, 20, 133);
    toggle(g0 + 2, 133, 12);
    // a crossing decode flips a bit that a miscorrecting decode in flight did not find (L)
    for (int col = 0; col < m - 1; col++) begin
      if (col == 20 || col == 21) continue;
      known = {170, m + 20, m + 21, m + col};
      if (complete_codeword(m, known, x, y)) break;
    end
    if (!complete_codeword(m, known, x, y)) $fatal(1, "no completion for L");
    foreach (known[i]) error_at(g0 + 2, 164, known[i]);
    // two errors in one row, component decoded twice 8 cycles apart (E)
    toggle(g0 + 2, 20, 3);
    toggle(g0 + 2, 20, 99);
    // three crossing flips into a component whose decode lands elsewhere (F in one commit, G
    // over two commits)
    // The fourth error is moved along the row until the four complete a codeword of weight 6.
    for (int col = 0; col < m - 1; col++) begin
      known = {64, 65, 66, m + col};
      if (complete_codeword(m, known, x, y)) break;
    end
    if (known.size() != 4 || !complete_codeword(m, known, x, y)) $fatal(1, "no completion for F");
    foreach (known[i]) error_at(g0 + 2, 200, known[i]);
    for (int col = 0; col < m - 1; col++) begin
      known = {80, 112, 113, m + col};
      if (complete_codeword(m, known, x2, y2)) break;
    end
    if (!complete_codeword(m, known, x2, y2)) $fatal(1, "no completion for G");
    foreach (known[i]) error_at(g0 + 2, 216, known[i]);
    // final pair with errors in both halves (H), and one whose only position is discarded but
    // is flipped by a row decode in flight (I)
    toggle(g0 + 1, 150, 120);
    toggle(g0 + 2, 120, 7);
    toggle(g0 + 1, 180, 100);
    // chain start whose decode lands in the zero half (Z)
    lane_zero = 0;
    for (int attempt = 0; attempt < 2000 && lane_zero == 0; attempt++) begin
      known = {};
      while (known.size() < 4) begin
        int candidate;
        bit seen;
        candidate = m + 224 + $urandom_range(30);
        seen = 1'b0;
        foreach (known[i]) if (known[i] == candidate) seen = 1'b1;
        if (!seen) known.push_back(candidate);
      end
      if (complete_codeword(m, known, x, y) && x < m && y < m) lane_zero = 1;
    end
    if (lane_zero == 0) $fatal(1, "no zero-half completion for case Z");
    foreach (known[i]) toggle(g0, 40, known[i] - m);
    // flushed decode (X): the bit stays wrong until a decode after the flush
    toggle(g0 + 1, 200, 250);

    for (int b = 0; b < 4; b++) queue_block(g0 + b, 0);
    wait_beats();

    plan_slot(g0 + 1, 0, 1'b0, "A1", RUN_DIRECTED);
    plan_slot(g0 + 2, 2, 1'b0, "A2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 2, 4, 1'b0, "B1", RUN_DIRECTED);
    plan_slot(g0 + 1, 2, 1'b0, "B2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 6, 1'b0, "C1", RUN_DIRECTED);
    plan_idle(15);
    plan_slot(g0 + 2, 11, 1'b0, "C2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 8, 1'b0, "D1", RUN_DIRECTED);
    plan_idle(16);
    plan_slot(g0 + 2, 9, 1'b0, "D2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 2, 1, 1'b0, "E1", RUN_DIRECTED);
    plan_idle(7);
    plan_slot(g0 + 2, 1, 1'b0, "E2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 4, 1'b0, "F1", RUN_DIRECTED);
    plan_slot(g0 + 2, 12, 1'b0, "F2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 5, 1'b0, "G1", RUN_DIRECTED);
    plan_idle(1);
    plan_slot(g0 + 1, 7, 1'b0, "G2", RUN_DIRECTED);
    plan_slot(g0 + 2, 13, 1'b0, "G3", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 2, 7, 1'b1, "H1", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 11, 1'b0, "I1", RUN_DIRECTED);
    plan_slot(g0 + 2, 6, 1'b1, "I2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0, 2, 1'b0, "Z1", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 2, 14, 1'b1, "J1", RUN_DIRECTED);
    plan_slot(g0 + 2, 14, 1'b0, "J2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 2, 8, 1'b1, "K1", RUN_DIRECTED);
    plan_idle(7);
    plan_slot(g0 + 2, 8, 1'b0, "K2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 10, 1'b0, "L1", RUN_DIRECTED);
    plan_slot(g0 + 2, 10, 1'b0, "L2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 12, 1'b0, "X1", RUN_DIRECTED);
    plan_idle(9);
    wait_plan();
    flush_now = 1'b1;
    step();
    plan_idle(2);
    plan_slot(g0 + 2, 15, 1'b0, "X2", RUN_DIRECTED);
    plan_idle(20);
    plan_slot(g0 + 1, 12, 1'b0, "X3", RUN_DIRECTED);
    wait_plan();
    drain();

    expect_lane("A1", 5, KEPT, 1);
    expect_lane("A2", 5, AGREED, 1);
    expect_lane("B1", 6, KEPT, 1);
    expect_lane("B2", 8, AGREED, 1);
    expect_lane("C1", 4, KEPT, 1);
    expect_lane("C2", 14, AGREED, 1);
    expect_lane("D1", 2, KEPT, 1);
    expect_lane("D2", 6, KEPT, 0);
    expect_lane("E1", 4, KEPT, 2);
    expect_lane("E2", 4, AGREED, 0);
    expect_lane("F2", 8, DROP_COUNT, 0);
    expect_lane("G3", 8, DROP_COUNT, 0);
    expect_lane("H1", 8, KEPT, 1);
    expect_lane("I1", 4, KEPT, 1);
    expect_lane("I2", 4, AGREED, 0);
    expect_lane("J1", 6, KEPT, 1);
    expect_lane("J2", 6, AGREED, 1);
    expect_lane("K1", 5, KEPT, 1);
    expect_lane("K2", 5, AGREED, 1);
    expect_lane("L1", 10, KEPT, 1);
    expect_lane("L2", 4, DROP_OTHER, 0);
    expect_lane("X2", 10, KEPT, 1);
    expect_lane("X3", 8, KEPT, 0);
    s = slots_by_label["F2"];
    if (s.recorded[8].size() != 3 || s.found[8].size() != 2) $fatal(1, "case F not set up");
    s = slots_by_label["G3"];
    if (s.recorded[8].size() != 3 || s.found[8].size() != 2) $fatal(1, "case G not set up");
    s = slots_by_label["H1"];
    if (s.found[8].size() != 2 || s.flips[8][0] != m + 7) $fatal(1, "case H not set up");
    s = slots_by_label["I2"];
    if (s.drops != 0 || s.found[4].size() != 1 || s.found[4][0] >= m)
      $fatal(1, "case I not set up");
    s = slots_by_label["J2"];
    if (s.found[6].size() != 2 || s.flips[6][0] != 60) $fatal(1, "case J not set up");
    s = slots_by_label["K2"];
    if (s.found[5].size() != 2 || s.flips[5][0] != 20) $fatal(1, "case K not set up");
    s = slots_by_label["L2"];
    if (s.drops != 1 || s.found[4].size() != 2 || s.recorded[4].size() != 1)
      $fatal(1, "case L not set up");
    s = slots_by_label["Z1"];
    if (s.result[8] != FAIL_ZERO_COLUMN) begin
      $fatal(1, "case Z: %s instead of the zero-half failure", s.result[8].name());
    end
    s = slots_by_label["X1"];
    if (!s.abandoned || s.done) $fatal(1, "case X: flushed slot committed");
    lane_count = 0;
    foreach (slots_by_label[label]) lane_count += slots_by_label[label].drops;
    // block offset, row, column, and whether the bit must end corrected
    fixed_list = '{
        '{1, 5, 37, 1},
        '{2, 37, 200, 1},
        '{1, 40, 70, 1},
        '{1, 40, 9, 1},
        '{1, 100, 190, 1},
        '{2, 190, 3, 1},
        '{1, 60, 230, 1},
        '{2, 230, 11, 1},
        '{1, 20, 133, 1},
        '{2, 133, 12, 1},
        '{1, 170, 164, 1},
        '{1, 130, 150, 1},
        '{2, 20, 3, 1},
        '{2, 20, 99, 1},
        '{2, 120, 7, 1},
        '{1, 150, 120, 0},
        '{1, 180, 100, 1},
        '{1, 200, 250, 1}
    };
    foreach (fixed_list[i]) begin
      if (bit_fixed(
              g0 + fixed_list[i][0], fixed_list[i][1], fixed_list[i][2]
          ) != fixed_list[i][3]) begin
        $fatal(1, "directed bit %0d: not corrected exactly once", i);
      end
    end
    $display("directed cases passed with %0d drops: DR-2 neighbours both ways and same-cycle read,",
             lane_count);
    $display("  each agreeing with one more own flip, DR-1 repeat, repeats after a discard,");
    $display("  more than two recorded in one and in two commits, a recording not its own,");
    $display("  pair 1 discard and a pair 1 agreement with every position discarded,");
    $display("  zero half, flush");
  endtask

  // RANDOM CHAINS
  // A period starts when its newest block is complete. Its slots run pass by pass, odd pairs
  // then even pairs, or are drawn at random with repeats and neighbours of recent slots.
  function automatic void plan_period(longint newest, longint first_block, int m, int window,
                                      int passes, bit random_order);
    int groups;
    int count;
    int k;
    longint g;
    longint oldest;
    request_t recent[$];
    request_t req;
    oldest = newest - window + 1;  // block 0
    groups = m / E;
    plan.delete();
    if (!random_order) begin
      for (int pass = 0; pass < passes; pass++) begin
        for (int odd = 1; odd >= 0; odd--) begin
          for (k = 1; k < window; k++) begin
            if (k % 2 != odd) continue;
            g = oldest + k;
            for (int group = 0; group < groups; group++) begin
              if (g < first_block) plan_idle(1);
              else plan_slot(g, group, k == 1, "", RUN_ORDER);
              if ($urandom_range(9) == 0) plan_idle(1);
            end
          end
        end
      end
      return;
    end
    count = passes * (window - 1) * groups;
    for (int i = 0; i < count; i++) begin
      req.valid = 1'b1;
      req.label = "";
      req.run   = RUN_RANDOM;
      if (recent.size() > 0 && $urandom_range(5) == 0) begin
        // the same slot again while its first decode is in flight
        req = recent[$urandom_range(recent.size()-1)];
      end else if (recent.size() > 0 && $urandom_range(2) == 0) begin
        // a neighbouring pair of a recent slot
        req = recent[$urandom_range(recent.size()-1)];
        req.block += ($urandom_range(1) == 0) ? -1 : 1;
        req.group = $urandom_range(groups - 1);
      end else begin
        req.block = oldest + 1 + $urandom_range(window - 2);
        req.group = $urandom_range(groups - 1);
      end
      if (req.block > newest) req.block = newest;
      if (req.block <= oldest) req.block = oldest + 1;
      if (req.block < first_block) begin
        plan_idle(1);
        continue;
      end
      req.final_column = req.block == oldest + 1;
      plan.push_back(req);
      recent.push_back(req);
      if (recent.size() > 12) void'(recent.pop_front());
      if ($urandom_range(3) == 0) plan_idle(1);
    end
  endfunction

  task automatic random_chain(int m, int t, int window, int passes, bit random_order, int blocks,
                              int density);
    longint g0;
    int errors;
    int rows;
    g0 = next_block;
    next_block += blocks;
    rows = rows_of(m);
    $display("chain at block %0d: m %0d t %0d W %0d passes %0d %s, %0d blocks, density %0d%%", g0,
             m, t, window, passes, random_order ? "random order" : "pass order", blocks, density);
    for (int b = 0; b < blocks; b++) begin
      // about density percent of t errors per component, some blocks far above t
      errors = (m * t * density) / 200;
      if ($urandom_range(5) == 0) errors = (m * (t + 2)) / 2;
      new_block(g0 + b, m, t, b == 0, errors);
      while (plan.size() > m / rows + 10 + $urandom_range(20)) step();
      queue_block(g0 + b, 10);
      wait_beats();
      plan_period(g0 + b, g0, m, window, passes, random_order);
    end
    wait_plan();
    drain();
  endtask

  // DECISION UNIT
  // The pair match and the decision of the array are driven here with records that the array
  // never builds itself. With L_D fixed, two commits of one bit are more than L_D cycles apart,
  // so no decode in flight sees one bit flipped twice, and the double and the third recording
  // after a double are reachable only from these ports.
  localparam int E_IDX_W = $clog2(E);
  localparam int T_IDX_W = $clog2(T_MAX);
  localparam int BLOCK_W = POS_W - E_IDX_W;
  localparam int UNIT_M = 256;
  localparam int UNIT_PAIR = 4;

  typedef enum int {
    REL_OWN,
    REL_ROW,
    REL_COLUMN,
    REL_NONE
  } relation_e;

  logic                                                                 unit_older_valid;
  logic                         [PAIR_ID_W-1:0]                         unit_older_pair;
  logic                         [    ROW_W-1:0]                         unit_older_first;
  logic                         [PAIR_ID_W-1:0]                         unit_older_next;
  logic                         [PAIR_ID_W-1:0]                         unit_older_prev;
  logic                                                                 unit_newer_valid;
  logic                         [    ROW_W-1:0]                         unit_newer_first;
  msn_hd_conflict_pkg::flip_t   [        E-1:0][T_MAX-1:0]              unit_older_flip;
  msn_hd_conflict_pkg::flip_t   [        E-1:0][T_MAX-1:0]              unit_newer_flip;
  msn_hd_conflict_pkg::flip_t   [        E-1:0][T_MAX-1:0]              unit_commit_flip;
  msn_hd_conflict_pkg::record_t [        E-1:0]                         unit_record;
  logic                                                                 unit_decide_valid;
  logic                         [        E-1:0][    E-1:0]              unit_cross_hit;
  logic                         [        E-1:0][    E-1:0][T_IDX_W-1:0] unit_cross_select;
  logic                         [        E-1:0][T_MAX-1:0]              unit_found_valid;
  logic                         [        E-1:0][T_MAX-1:0][E_IDX_W-1:0] unit_found_lane;
  logic                         [        E-1:0][T_MAX-1:0][  T_MAX-1:0] unit_own_hit;
  logic                                                                 unit_own;
  logic                         [  BLOCK_W-1:0]                         unit_base_block;
  logic                         [        E-1:0][T_MAX-1:0]              unit_commit;
  logic                         [        E-1:0]                         unit_drop;

  msn_hd_conflict_pair #(
      .E    (E),
      .PAIRS(PAIRS)
  ) u_unit_pair (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_older_valid     (unit_older_valid),
      .i_older_pair      (unit_older_pair),
      .i_older_first     (unit_older_first),
      .i_older_next      (unit_older_next),
      .i_older_next_valid(1'b1),
      .i_older_prev      (unit_older_prev),
      .i_older_prev_valid(1'b1),
      .i_older_m         (POS_W'(UNIT_M)),
      .i_older_flip      (unit_older_flip),
      .i_newer_valid     (unit_newer_valid),
      .i_newer_pair      (PAIR_ID_W'(UNIT_PAIR)),
      .i_newer_first     (unit_newer_first),
      .i_newer_flip      (unit_newer_flip),
      .o_cross_hit       (unit_cross_hit),
      .o_cross_select    (unit_cross_select),
      .o_found_valid     (unit_found_valid),
      .o_found_lane      (unit_found_lane),
      .o_own_hit         (unit_own_hit),
      .o_own             (unit_own),
      .o_base_block      (unit_base_block)
  );

  msn_hd_conflict_decide #(
      .E(E)
  ) u_unit_decide (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (unit_decide_valid),
      .i_record      (unit_record),
      .i_flip        (unit_newer_flip),
      .i_commit_flip (unit_commit_flip),
      .i_cross_hit   (unit_cross_hit),
      .i_cross_select(unit_cross_select),
      .i_found_valid (unit_found_valid),
      .i_found_lane  (unit_found_lane),
      .i_own_hit     (unit_own_hit),
      .i_own         (unit_own),
      .i_base_block  (unit_base_block),
      .o_commit      (unit_commit),
      .o_drop        (unit_drop)
  );

  int count_unit[5];  // by verdict_e
  int count_unit_double_new;
  int count_unit_double_third;
  int count_unit_lanes;

  // Where a flip of older lane c at position s lands in the newer slot: lane and position.
  function automatic bit unit_land(relation_e relation, int older_first, int newer_first, int c,
                                   int s, output int lane, output int q);
    int j;
    j = older_first + c;
    lane = -1;
    q = -1;
    if (relation == REL_OWN) begin
      lane = c;
      q = s;
    end else if (relation == REL_ROW && s >= UNIT_M && s - UNIT_M >= newer_first
                 && s - UNIT_M < newer_first + E) begin
      lane = s - UNIT_M - newer_first;
      q = j;
    end else if (relation == REL_COLUMN && s < UNIT_M && s >= newer_first
                 && s < newer_first + E) begin
      lane = s - newer_first;
      q = UNIT_M + j;
    end
    return lane >= 0;
  endfunction

  function automatic bit in_list(pos_list_t list, int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int pick(pos_list_t list);
    return list[$urandom_range(list.size()-1)];
  endfunction

  // One vector: the older slot's flips and the newer slot's positions, registered by the pair
  // match, then the record and the older slot's commit mask at the decision.
  task automatic unit_vector(int style);
    relation_e relation;
    int older_first;
    int newer_first;
    int lane;
    int q;
    int s;
    int flips;
    int count;
    pos_list_t older_pos[E];
    pos_list_t landed[E];  // positions of each newer lane that the older slot flips
    pos_list_t committed[E];  // the part of them that commits
    pos_list_t found[E];
    pos_list_t recorded;
    pos_list_t changed;
    verdict_e verdict;
    bit expect_commit;
    bit expect_drop;
    bit double_new;

    relation = relation_e'($urandom_range(3));
    if (style != 0) relation = REL_ROW;
    newer_first = E * $urandom_range(UNIT_M / E - 1);
    older_first = (relation == REL_OWN) ? newer_first : E * $urandom_range(UNIT_M / E - 1);
    unit_older_valid = 1'b1;
    unit_newer_valid = 1'b1;
    unit_newer_first = ROW_W'(newer_first);
    unit_older_first = ROW_W'(older_first);
    case (relation)
      REL_OWN: unit_older_pair = PAIR_ID_W'(UNIT_PAIR);
      REL_ROW: unit_older_pair = PAIR_ID_W'(UNIT_PAIR - 1);
      REL_COLUMN: unit_older_pair = PAIR_ID_W'(UNIT_PAIR + 1);
      default: unit_older_pair = PAIR_ID_W'(UNIT_PAIR + 3);
    endcase
    unit_older_next = unit_older_pair + 1'b1;
    unit_older_prev = unit_older_pair - 1'b1;

    // older slot
    for (int c = 0; c < E; c++) begin
      older_pos[c] = {};
      flips = $urandom_range(T_MAX);
      while (older_pos[c].size() < flips) begin
        if ($urandom_range(1) == 0) begin
          s = $urandom_range(2 * UNIT_M - 1);
        end else if (relation == REL_COLUMN) begin
          s = newer_first + $urandom_range(E - 1);
        end else begin
          s = UNIT_M + newer_first + $urandom_range(E - 1);
        end
        if (!in_list(older_pos[c], s)) older_pos[c].push_back(s);
      end
    end
    for (int e = 0; e < E; e++) begin
      landed[e] = {};
      committed[e] = {};
    end
    for (int c = 0; c < E; c++) begin
      for (int t = 0; t < T_MAX; t++) begin
        unit_older_flip[c][t]  = '0;
        unit_commit_flip[c][t] = '0;
        if (t >= older_pos[c].size()) continue;
        s = older_pos[c][t];
        unit_older_flip[c][t].found = 1'b1;
        unit_older_flip[c][t].commit = $urandom_range(7) != 0;
        unit_older_flip[c][t].row_half = s >= UNIT_M;
        unit_older_flip[c][t].index = ROW_W'((s >= UNIT_M) ? s - UNIT_M : s);
        unit_older_flip[c][t].pos = POS_W'(s);
        unit_commit_flip[c][t] = unit_older_flip[c][t];
        unit_commit_flip[c][t].commit = unit_older_flip[c][t].commit && $urandom_range(3) != 0;
        if (unit_older_flip[c][t].commit && unit_land(
                relation, older_first, newer_first, c, s, lane, q
            )) begin
          landed[lane].push_back(q);
          if (unit_commit_flip[c][t].commit) committed[lane].push_back(q);
        end
      end
    end

    // newer slot and its record
    for (int e = 0; e < E; e++) begin
      found[e] = {};
      flips = $urandom_range(T_MAX);
      while (found[e].size() < flips) begin
        if (landed[e].size() > 0 && $urandom_range(1) == 0) s = pick(landed[e]);
        else s = $urandom_range(2 * UNIT_M - 1);
        if (!in_list(found[e], s)) found[e].push_back(s);
      end
      for (int u = 0; u < T_MAX; u++) begin
        unit_newer_flip[e][u] = '0;
        if (u >= found[e].size()) continue;
        unit_newer_flip[e][u].found = 1'b1;
        unit_newer_flip[e][u].commit = $urandom_range(7) != 0;
        unit_newer_flip[e][u].row_half = found[e][u] >= UNIT_M;
        unit_newer_flip[e][u].index = ROW_W'(
            (found[e][u] >= UNIT_M) ? found[e][u] - UNIT_M : found[e][u]);
        unit_newer_flip[e][u].pos = POS_W'(found[e][u]);
      end
      count = $urandom_range(3);
      if (style == 1) count = 2;
      if (style == 2) count = 1;
      unit_record[e].count = 2'(count);
      for (int k = 0; k < 2; k++) begin
        case ($urandom_range(
            3
        ))
          0: s = (found[e].size() > 0) ? pick(found[e]) : $urandom_range(2 * UNIT_M - 1);
          1: s = (landed[e].size() > 0) ? pick(landed[e]) : $urandom_range(2 * UNIT_M - 1);
          default: s = $urandom_range(2 * UNIT_M - 1);
        endcase
        unit_record[e].pos[k] = POS_W'(s);
      end
      // doubles in the record, and the kept position flipped again by the commit
      if (style == 1 || $urandom_range(3) == 0) unit_record[e].pos[1] = unit_record[e].pos[0];
      if ((style == 2 || $urandom_range(3) == 0) && committed[e].size() > 0) begin
        unit_record[e].pos[0] = POS_W'(pick(committed[e]));
      end
    end

    @(negedge clk);
    unit_decide_valid = 1'b1;
    @(posedge clk);

    for (int e = 0; e < E; e++) begin
      recorded = {};
      for (int k = 0; k < count_min(int'(unit_record[e].count), 2); k++) begin
        recorded.push_back(int'(unit_record[e].pos[k]));
      end
      if (unit_record[e].count == 2'd3) recorded.push_back(-1);
      double_new = recorded.size() == 1 && committed[e].size() == 1
          && committed[e][0] == recorded[0];
      foreach (committed[e][i]) recorded.push_back(committed[e][i]);
      verdict = conflict_verdict(found[e], recorded, changed);
      count_unit[int'(verdict)]++;
      if (double_new && verdict == DOUBLED) count_unit_double_new++;
      if (unit_record[e].count >= 2'd2 && unit_record[e].pos[0] == unit_record[e].pos[1]
          && recorded.size() == 3) begin
        count_unit_double_third++;
      end
      count_unit_lanes++;
      expect_drop = (verdict == DROP_OTHER || verdict == DROP_COUNT) && found[e].size() > 0;
      if (unit_drop[e] != expect_drop) begin
        $fatal(1, "decision unit lane %0d: drop %0b, expected %0b (%s, found %p, recorded %p)", e,
               unit_drop[e], expect_drop, verdict.name(), found[e], recorded);
      end
      for (int u = 0; u < T_MAX; u++) begin
        expect_commit = u < found[e].size() && unit_newer_flip[e][u].commit
            && (verdict == KEPT || verdict == AGREED || verdict == DOUBLED)
            && !in_list(changed, found[e][u]);
        if (unit_commit[e][u] != expect_commit) begin
          $fatal(1, "decision unit lane %0d position %0d: commit %0b, expected %0b (%s, %s)", e, u,
                 unit_commit[e][u], expect_commit, relation.name(),
                 $sformatf("found %p, recorded %p", found[e], recorded));
        end
      end
    end
    @(negedge clk);
    unit_decide_valid = 1'b0;
    unit_older_valid  = 1'b0;
    unit_newer_valid  = 1'b0;
  endtask

  function automatic int count_min(int a, int b);
    return (a < b) ? a : b;
  endfunction

  task automatic decision_unit(int vectors);
    // doubles in the record, the kept position flipped back by the commit, then random
    for (int i = 0; i < 20; i++) unit_vector(1);
    for (int i = 0; i < 20; i++) unit_vector(2);
    for (int i = 0; i < vectors; i++) unit_vector(0);
    $display("decision unit: %0d lanes, kept %0d agreed %0d doubled %0d (%0d by the commit),",
             count_unit_lanes, count_unit[int'(KEPT)], count_unit[int'(AGREED)],
             count_unit[int'(DOUBLED)], count_unit_double_new);
    $display("  not own %0d, more than two %0d (%0d a third after a double)",
             count_unit[int'(DROP_OTHER)], count_unit[int'(DROP_COUNT)], count_unit_double_third);
    if (count_unit[int'(DOUBLED)] < 20 || count_unit_double_new < 10 || count_unit_double_third < 10
        || count_unit[int'(AGREED)] < 20 || count_unit[int'(DROP_OTHER)] < 20) begin
      $fatal(1, "decision unit stimulus missed a case");
    end
  endtask

  // MAIN
  int seed;
  int chains;

  initial begin
    int  m;
    int  t;
    int  window;
    real drop_rate;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("chains=%d", chains)) chains = 6;
    void'($urandom(seed));
    build_field();
    build_generators();
    for (int x = 0; x < RING; x++) begin
      blk_id[x] = -1;
      blk_m[x]  = M_MIN;
    end
    next_block = 0;
    cycle = 0;
    slot_count = 0;
    flush_now = 1'b0;

    rst_n = 1'b0;
    flush = 1'b0;
    issue_valid = 1'b0;
    issue_pair = '0;
    issue_prev = '0;
    issue_prev_valid = 1'b0;
    issue_next = '0;
    issue_next_valid = 1'b0;
    issue_slot = '0;
    issue_prev_slot = '0;
    issue_first = '0;
    issue_m_sel = M_256;
    issue_t_sel = T_2;
    issue_zero_column = 1'b0;
    issue_final_column = 1'b0;
    ingest_valid = 1'b0;
    ingest_slot = '0;
    ingest_next_slot = '0;
    ingest_first = 1'b0;
    ingest_chain_start = 1'b0;
    ingest_m_sel = '0;
    ingest_row = '0;
    ingest_data = '0;
    unit_older_valid = 1'b0;
    unit_newer_valid = 1'b0;
    unit_decide_valid = 1'b0;
    unit_older_flip = '0;
    unit_newer_flip = '0;
    unit_commit_flip = '0;
    unit_record = '0;
    unit_older_first = '0;
    unit_newer_first = '0;
    unit_older_pair = '0;
    unit_older_next = '0;
    unit_older_prev = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed_cases();
    decision_unit(400);

    for (int c = 0; c < chains; c++) begin
      m = M_MIN + M_STEP * ((seed + c) % M_NUM);
      t = T_MIN + $urandom_range(T_MAX - T_MIN);
      window = 5 + $urandom_range(3);
      random_chain(m, t, window, 1 + $urandom_range(1), c % 2 == 1, window + 2,
                   40 + 20 * $urandom_range(3));
    end

    for (int run = RUN_ORDER; run <= RUN_RANDOM; run++) begin
      drop_rate = (count_with_flips[run] == 0) ? 0.0 :
          100.0 * real'(count_run_drops[run]) / real'(count_with_flips[run]);
      $display("%s: %0d of %0d decodes with positions dropped (%0.2f%%)",
               (run == RUN_RANDOM) ? "random order" : "pass order", count_run_drops[run],
               count_with_flips[run], drop_rate);
    end
    $display("slots %0d cycles %0d decodes with positions %0d flips %0d abandoned %0d", slot_count,
             cycle, count_decodes, count_flips, count_abandoned);
    $display("failures: degree %0d roots %0d count %0d zero half %0d; discarded %0d",
             count_fail[int'(FAIL_DEGREE)], count_fail[int'(FAIL_ROOTS)],
             count_fail[int'(FAIL_COUNT)], count_fail[int'(FAIL_ZERO_COLUMN)], count_discard);
    $display(
        "agreements %0d (%0d with flips left to commit); drops: not own %0d, more than two %0d",
        count_agree, count_partial, count_other, count_count);
    $display("reference decodes: %0d settled by the error pattern, %0d beyond t + 1", count_known,
             count_searched);
    if (count_agree < 5 || count_partial < 5 || count_other == 0 || count_count < 2
        || count_discard == 0 || count_fail[int'(FAIL_COUNT)]
        + count_fail[int'(FAIL_DEGREE)] + count_fail[int'(FAIL_ROOTS)] == 0
        || count_fail[int'(FAIL_ZERO_COLUMN)] == 0 || count_run_drops[RUN_RANDOM] == 0) begin
      $fatal(1, "stimulus missed a case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
