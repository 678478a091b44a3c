// Syndrome store checked against a shadow copy of the window bits that ingest writes and commits toggle.
module msn_fv_synd_store #(
    parameter int GF_M = 4,
    parameter int GF_POLY = 'h13,  // x^4 + x + 1
    parameter int M_MAX = 8,
    parameter int M_NUM = 2,
    parameter int M_STEP = 2,
    parameter int E = 2,
    parameter int T_MAX = 2,
    parameter int SLOTS = 3,
    parameter int BEAT_ROWS = 2,
    parameter int BEAT_W = 16,
    parameter int CHECK_PAIR = -1,  // pair entry whose syndromes are compared, -1 for all
    parameter int CHECK_INDEX = -1,  // component index compared, -1 for all
    parameter bit CHECK_RECOMPUTE = 1'b1,  // compare the running sum with the recomputation
    localparam int NUM_S = T_MAX,
    localparam int SLOT_IDX_W = $clog2(SLOTS),
    localparam int M_SEL_W = (M_NUM > 1) ? $clog2(M_NUM) : 1,
    localparam int ROW_W = $clog2(M_MAX),
    localparam int POS_W = ROW_W + 1,
    localparam int E_IDX_W = $clog2(E),
    localparam int SYND_BITS = GF_M * NUM_S + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // INGEST
    input logic                  i_ingest_valid,
    input logic [SLOT_IDX_W-1:0] i_ingest_slot,
    input logic [SLOT_IDX_W-1:0] i_ingest_next_slot,
    input logic                  i_ingest_first,
    input logic                  i_ingest_chain_start,
    input logic [   M_SEL_W-1:0] i_ingest_m_sel,
    input logic [     ROW_W-1:0] i_ingest_row,
    input logic [    BEAT_W-1:0] i_ingest_data,

    // READ
    input logic                  i_read_valid,
    input logic [SLOT_IDX_W-1:0] i_read_pair,
    input logic [     ROW_W-1:0] i_read_first,

    // COMMIT
    input logic                                        i_commit_valid,
    input logic [SLOT_IDX_W-1:0]                       i_commit_pair,
    input logic [     ROW_W-1:0]                       i_commit_first,
    input logic [   M_SEL_W-1:0]                       i_commit_m_sel,
    input logic [SLOT_IDX_W-1:0]                       i_commit_prev,
    input logic                                        i_commit_prev_valid,
    input logic [SLOT_IDX_W-1:0]                       i_commit_next,
    input logic                                        i_commit_next_valid,
    input logic [         E-1:0][T_MAX-1:0]            i_commit_flip_valid,
    input logic [         E-1:0][T_MAX-1:0][POS_W-1:0] i_commit_pos,
    input logic [         E-1:0][T_MAX-1:0][ GF_M-1:0] i_commit_element,

    // CHECK
    input logic                  i_check_valid,
    input logic [SLOT_IDX_W-1:0] i_check_pair,
    input logic [     NUM_S-1:0] i_check_synd_en
);

  typedef logic [SYND_BITS-1:0] synd_t;
  typedef logic [SLOTS-1:0][M_MAX-1:0][M_MAX-1:0] window_t;  // [block][row][column]
  typedef logic [SLOTS-1:0][M_MAX-1:0][SYND_BITS-1:0] synd_array_t;  // [pair entry][index]
  typedef logic [SLOTS-1:0][M_SEL_W-1:0] entry_m_sel_t;
  typedef logic [SLOTS-1:0][SLOT_IDX_W-1:0] entry_slot_t;

  // DUT
  logic                        read_out_valid;
  logic [E-1:0][SYND_BITS-1:0] read_synd;
  logic                        check_out_valid;
  logic                        check_nonzero;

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
  ) u_store (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ingest_valid      (i_ingest_valid),
      .i_ingest_slot       (i_ingest_slot),
      .i_ingest_next_slot  (i_ingest_next_slot),
      .i_ingest_first      (i_ingest_first),
      .i_ingest_chain_start(i_ingest_chain_start),
      .i_ingest_m_sel      (i_ingest_m_sel),
      .i_ingest_row        (i_ingest_row),
      .i_ingest_data       (i_ingest_data),
      .i_read_valid        (i_read_valid),
      .i_read_pair         (i_read_pair),
      .i_read_first        (i_read_first),
      .o_read_valid        (read_out_valid),
      .o_read_synd         (read_synd),
      .i_commit_valid      (i_commit_valid),
      .i_commit_pair       (i_commit_pair),
      .i_commit_first      (i_commit_first),
      .i_commit_m_sel      (i_commit_m_sel),
      .i_commit_prev       (i_commit_prev),
      .i_commit_prev_valid (i_commit_prev_valid),
      .i_commit_next       (i_commit_next),
      .i_commit_next_valid (i_commit_next_valid),
      .i_commit_flip_valid (i_commit_flip_valid),
      .i_commit_pos        (i_commit_pos),
      .i_commit_element    (i_commit_element),
      .i_check_valid       (i_check_valid),
      .i_check_pair        (i_check_pair),
      .i_check_synd_en     (i_check_synd_en),
      .o_check_valid       (check_out_valid),
      .o_check_nonzero     (check_nonzero)
  );

  // FIELD AND CODE TABLES
  // Built here from the polynomial, so the reference shares nothing with the store's package.
  localparam int ORDER = (1 << GF_M) - 1;

  typedef logic [M_NUM-1:0][M_MAX-1:0][SYND_BITS-1:0] coef_table_t;

  function automatic int m_of(int select);
    return M_MAX - M_STEP * (M_NUM - 1 - select);
  endfunction

  function automatic int rows_per_beat(int m);
    int rows;
    rows = 1;
    for (int k = 1; k <= BEAT_ROWS; k++) if (k * m <= BEAT_W && m % k == 0) rows = k;
    return rows;
  endfunction

  // Contribution of one bit at exponent x of a component; x = -1 is the extended parity bit.
  function automatic synd_t bit_synd(int x);
    synd_t result;
    int power[ORDER];
    power[0] = 1;
    for (int i = 1; i < ORDER; i++) begin
      power[i] = power[i-1] << 1;
      if (((power[i] >> GF_M) & 1) != 0) power[i] = power[i] ^ GF_POLY;
    end
    result = '0;
    result[SYND_BITS-1] = 1'b1;
    if (x >= 0) begin
      for (int s = 0; s < NUM_S; s++) result[s*GF_M+:GF_M] = GF_M'(power[((2*s+1)*x)%ORDER]);
    end
    return result;
  endfunction

  // Column c of row j of the row block is bit m + c of component j.
  function automatic coef_table_t row_coefs();
    coef_table_t table_out;
    for (int v = 0; v < M_NUM; v++) begin
      for (int c = 0; c < M_MAX; c++) begin
        table_out[v][c] = (c < m_of(v)) ? bit_synd(m_of(v) - 2 - c) : '0;
      end
    end
    return table_out;
  endfunction

  // Row r of column j of the column block is bit r of component j.
  function automatic coef_table_t column_coefs();
    coef_table_t table_out;
    for (int v = 0; v < M_NUM; v++) begin
      for (int r = 0; r < M_MAX; r++) begin
        table_out[v][r] = (r < m_of(v)) ? bit_synd(2 * m_of(v) - 2 - r) : '0;
      end
    end
    return table_out;
  endfunction

  localparam coef_table_t ROW_COEF = row_coefs();
  localparam coef_table_t COLUMN_COEF = column_coefs();

  // Located element of a flip at each position, taken from S1 of the bit's contribution. The
  // extended parity bit has none.
  typedef logic [M_NUM-1:0][2*M_MAX-1:0][GF_M-1:0] element_table_t;

  function automatic element_table_t element_values();
    element_table_t table_out;
    synd_t contribution;
    for (int v = 0; v < M_NUM; v++) begin
      for (int pos = 0; pos < 2 * M_MAX; pos++) begin
        contribution = (pos < 2 * m_of(v) - 1) ? bit_synd(2 * m_of(v) - 2 - pos) : '0;
        table_out[v][pos] = contribution[GF_M-1:0];
      end
    end
    return table_out;
  endfunction

  localparam element_table_t ELEMENT = element_values();

  // MODE TABLES
  // Mode values are looked up, so that no multiply or modulo of a signal reaches the solver.
  typedef logic [POS_W:0] count_t;
  typedef logic [M_NUM-1:0][POS_W:0] mode_table_t;

  function automatic mode_table_t mode_values(bit rows);
    mode_table_t values;
    for (int v = 0; v < M_NUM; v++) values[v] = count_t'(rows ? rows_per_beat(m_of(v)) : m_of(v));
    return values;
  endfunction

  localparam mode_table_t M_VALUE = mode_values(1'b0);
  localparam mode_table_t ROWS_VALUE = mode_values(1'b1);

  // Syndromes of every pair entry, from the rows of its own block and the columns of its source.
  function automatic synd_array_t recompute(window_t bits, entry_m_sel_t block_m_sel,
                                            logic [SLOTS-1:0] rows, logic [SLOTS-1:0] columns,
                                            entry_slot_t source);
    synd_array_t result;
    synd_t row_part;
    synd_t column_part;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < M_MAX; j++) begin
        row_part = '0;
        column_part = '0;
        for (int c = 0; c < M_MAX; c++) begin
          if (bits[p][j][c]) row_part ^= ROW_COEF[block_m_sel[p]][c];
        end
        for (int x = 0; x < SLOTS; x++) begin
          for (int r = 0; r < M_MAX; r++) begin
            if (source[p] == SLOT_IDX_W'(x) && bits[x][r][j]) begin
              column_part ^= COLUMN_COEF[block_m_sel[x]][r];
            end
          end
        end
        result[p][j] = (row_part & {SYND_BITS{rows[p]}}) ^ (column_part & {SYND_BITS{columns[p]}});
      end
    end
    return result;
  endfunction

  // SHADOW STATE
  // Block data is kept under the pair entry that holds the block's rows. A pair is tracked while
  // the shadow knows both of its halves, and only tracked pairs are compared.
  window_t                                  block_r;
  logic    [     SLOTS-1:0][   M_SEL_W-1:0] block_m_sel_r;
  logic    [     SLOTS-1:0]                 has_rows_r;  // rows are block_r of the same entry
  logic    [     SLOTS-1:0]                 column_valid_r;  // else the all-zero predecessor
  logic    [     SLOTS-1:0][SLOT_IDX_W-1:0] column_src_r;  // entry whose block gives the columns
  logic    [     SLOTS-1:0][   M_SEL_W-1:0] pair_m_sel_r;
  logic    [     SLOTS-1:0]                 tracked_r;

  // open block of the ingest stream
  logic                                     open_r;
  logic    [SLOT_IDX_W-1:0]                 open_slot_r;
  logic    [SLOT_IDX_W-1:0]                 open_next_r;
  logic    [   M_SEL_W-1:0]                 open_m_sel_r;
  logic    [       ROW_W:0]                 open_row_r;
  logic                                     ring_valid_r;  // a block has opened since reset
  logic    [SLOT_IDX_W-1:0]                 ring_next_r;  // entry of the next block

  // EVENTS OF THIS CYCLE
  logic                                     ingest_event;
  logic                                     first_event;
  logic                                     commit_event;
  count_t                                   ingest_m;
  count_t                                   ingest_rows;
  count_t                                   commit_m;
  count_t                                   open_m;
  logic    [2*M_MAX-1:0][GF_M-1:0]          commit_elements;  // by position, in the commit mode

  assign ingest_event = i_rst_n && i_ingest_valid;
  assign first_event  = ingest_event && i_ingest_first;
  assign commit_event = i_rst_n && i_commit_valid;

  always_comb begin
    ingest_m = '0;
    ingest_rows = '0;
    commit_m = '0;
    commit_elements = '0;
    open_m = '0;
    for (int v = 0; v < M_NUM; v++) begin
      if (i_ingest_m_sel == M_SEL_W'(v)) begin
        ingest_m = M_VALUE[v];
        ingest_rows = ROWS_VALUE[v];
      end
      if (i_commit_m_sel == M_SEL_W'(v)) begin
        commit_m = M_VALUE[v];
        commit_elements = ELEMENT[v];
      end
      if (open_m_sel_r == M_SEL_W'(v)) open_m = M_VALUE[v];
    end
  end

  // INGEST STEP
  // A beat lands together with the commit of the same cycle, after the clear of its first beat,
  // so the commit is judged against the pairing as the beat leaves it.
  window_t                             ing_block;
  window_t                             beat_bits;
  logic    [SLOTS-1:0]                 cleared;
  logic    [SLOTS-1:0][   M_SEL_W-1:0] ing_block_m_sel;
  logic    [SLOTS-1:0]                 ing_has_rows;
  logic    [SLOTS-1:0]                 ing_column_valid;
  logic    [SLOTS-1:0][SLOT_IDX_W-1:0] ing_column_src;
  logic    [SLOTS-1:0][   M_SEL_W-1:0] ing_pair_m_sel;
  logic    [SLOTS-1:0]                 ing_tracked;

  always_comb begin
    ing_block = block_r;
    ing_block_m_sel = block_m_sel_r;
    ing_has_rows = has_rows_r;
    ing_column_valid = column_valid_r;
    ing_column_src = column_src_r;
    ing_pair_m_sel = pair_m_sel_r;
    ing_tracked = tracked_r;
    cleared = '0;

    if (first_event) begin
      for (int n = 0; n < SLOTS; n++) begin
        if (n != int'(i_ingest_next_slot) && column_valid_r[n]
            && column_src_r[n] == i_ingest_slot) begin
          ing_tracked[n] = 1'b0;  // its column block is overwritten
        end
      end
      for (int x = 0; x < SLOTS; x++) begin
        if (i_ingest_slot == SLOT_IDX_W'(x)) begin
          ing_block[x] = '0;
          ing_block_m_sel[x] = i_ingest_m_sel;
          ing_has_rows[x] = 1'b1;
          ing_pair_m_sel[x] = i_ingest_m_sel;
          if (i_ingest_chain_start) begin
            ing_column_valid[x] = 1'b0;
            ing_tracked[x] = 1'b1;
            cleared[x] = 1'b1;
          end
        end
        if (i_ingest_next_slot == SLOT_IDX_W'(x)) begin
          ing_has_rows[x] = 1'b0;
          ing_column_valid[x] = 1'b1;
          ing_column_src[x] = i_ingest_slot;
          ing_pair_m_sel[x] = i_ingest_m_sel;
          ing_tracked[x] = 1'b1;
          cleared[x] = 1'b1;
        end
      end
    end

    // Rows are added, not written. The contract writes every row once after the clear, so the
    // two agree, and the sum also matches a window that keeps flips apart from the data.
    beat_bits = '0;
    if (ingest_event) begin
      for (int v = 0; v < M_NUM; v++) begin
        if (i_ingest_m_sel == M_SEL_W'(v)) begin
          for (int x = 0; x < SLOTS; x++) begin
            for (int k = 0; k < rows_per_beat(m_of(v)); k++) begin
              for (int r = 0; r < M_MAX; r++) begin
                for (int c = 0; c < m_of(v); c++) begin
                  if (i_ingest_slot == SLOT_IDX_W'(x) && count_t'(i_ingest_row) + count_t'(k) == count_t'(r)) begin
                    beat_bits[x][r][c] = i_ingest_data[k*m_of(v)+c];
                  end
                end
              end
            end
          end
        end
      end
    end
    ing_block ^= beat_bits;
  end

  // COMMIT STEP
  logic    [E-1:0][T_MAX-1:0] row_flip;  // in the row half of its component
  logic    [E-1:0][T_MAX-1:0] column_flip;
  logic                       any_row_flip;
  logic                       any_column_flip;
  window_t                    toggle;
  window_t                    block_nxt;

  count_t  [E-1:0]            component;  // index j of each engine
  count_t  [E-1:0][T_MAX-1:0] row_column;  // column of a row-half flip

  always_comb begin
    for (int e = 0; e < E; e++) begin
      component[e] = count_t'(i_commit_first) + count_t'(e);
      for (int t = 0; t < T_MAX; t++) begin
        row_flip[e][t] = commit_event && i_commit_flip_valid[e][t]
            && count_t'(i_commit_pos[e][t]) >= commit_m;
        column_flip[e][t] = commit_event && i_commit_flip_valid[e][t]
            && count_t'(i_commit_pos[e][t]) < commit_m;
        row_column[e][t] = count_t'(i_commit_pos[e][t]) - commit_m;
      end
    end
    any_row_flip = |row_flip;
    any_column_flip = |column_flip;
  end

  always_comb begin
    toggle = '0;
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        for (int x = 0; x < SLOTS; x++) begin
          for (int r = 0; r < M_MAX; r++) begin
            for (int c = 0; c < M_MAX; c++) begin
              // row half: bit (j, pos - m) of the pair's row block
              if (row_flip[e][t] && i_commit_pair == SLOT_IDX_W'(x)
                  && component[e] == count_t'(r) && row_column[e][t] == count_t'(c)) begin
                toggle[x][r][c] ^= 1'b1;
              end
              // column half: bit (pos, j) of the pair's column block
              if (column_flip[e][t] && ing_column_src[i_commit_pair] == SLOT_IDX_W'(x)
                  && count_t'(i_commit_pos[e][t]) == count_t'(r) && component[e] == count_t'(c)) begin
                toggle[x][r][c] ^= 1'b1;
              end
            end
          end
        end
      end
    end
    block_nxt = ing_block ^ toggle;
  end

  // SHADOW UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r      <= '0;
      has_rows_r     <= '0;
      column_valid_r <= '0;
      column_src_r   <= '0;
      pair_m_sel_r   <= '0;
      block_m_sel_r  <= '0;
      open_r         <= 1'b0;
      open_slot_r    <= '0;
      open_next_r    <= '0;
      open_m_sel_r   <= '0;
      open_row_r     <= '0;
      ring_valid_r   <= 1'b0;
      ring_next_r    <= '0;
    end else begin
      tracked_r      <= ing_tracked;
      has_rows_r     <= ing_has_rows;
      column_valid_r <= ing_column_valid;
      column_src_r   <= ing_column_src;
      pair_m_sel_r   <= ing_pair_m_sel;
      block_m_sel_r  <= ing_block_m_sel;
      if (ingest_event) begin
        open_r       <= count_t'(i_ingest_row) + ingest_rows < ingest_m;
        open_slot_r  <= i_ingest_slot;
        open_next_r  <= i_ingest_next_slot;
        open_m_sel_r <= i_ingest_m_sel;
        open_row_r   <= (ROW_W + 1)'(count_t'(i_ingest_row) + ingest_rows);
      end
      if (first_event) begin
        ring_valid_r <= 1'b1;
        ring_next_r  <= i_ingest_next_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    block_r <= block_nxt;
  end

  // RECOMPUTED SYNDROMES
  // Syndromes of the shadow as it stands, which the store holds one cycle later.
  synd_array_t expected;

  assign expected = recompute(block_r, block_m_sel_r, has_rows_r, column_valid_r, column_src_r);

  // RUNNING SYNDROMES
  // The same syndromes kept as a running sum. Every bit that a beat writes or a commit toggles adds
  // its contribution to each pair entry that holds it, found from the shadow's pairing. The store
  // is compared with this sum, and the sum with the recomputation.
  synd_array_t             running_change;
  synd_array_t             running_r;
  synd_array_t             running_delay_r;
  logic        [SLOTS-1:0] running_tracked_r;

  function automatic synd_t row_synd(logic [M_MAX-1:0] bits, logic [M_SEL_W-1:0] m_sel);
    synd_t result;
    result = '0;
    for (int c = 0; c < M_MAX; c++) if (bits[c]) result ^= ROW_COEF[m_sel][c];
    return result;
  endfunction

  logic [BEAT_ROWS-1:0][M_MAX-1:0] beat_rows;

  always_comb begin
    beat_rows = '0;
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int v = 0; v < M_NUM; v++) begin
        if (i_ingest_m_sel == M_SEL_W'(v) && k < rows_per_beat(m_of(v))) begin
          for (int c = 0; c < m_of(v); c++) beat_rows[k][c] = i_ingest_data[k*m_of(v)+c];
        end
      end
    end
  end

  always_comb begin
    running_change = '0;

    // beat rows into the row entry, beat columns into the entry collecting them
    for (int k = 0; k < BEAT_ROWS; k++) begin
      for (int p = 0; p < SLOTS; p++) begin
        for (int j = 0; j < M_MAX; j++) begin
          if (ingest_event && i_ingest_slot == SLOT_IDX_W'(p)
              && count_t'(i_ingest_row) + count_t'(k) == count_t'(j)) begin
            running_change[p][j] ^= row_synd(beat_rows[k], i_ingest_m_sel);
          end
          if (ingest_event && ing_column_valid[p] && ing_column_src[p] == i_ingest_slot
              && beat_rows[k][j]) begin
            running_change[p][j] ^= COLUMN_COEF[i_ingest_m_sel][i_ingest_row+ROW_W'(k)];
          end
        end
      end
    end

    // flipped bits into both components that hold them
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        for (int p = 0; p < SLOTS; p++) begin
          for (int j = 0; j < M_MAX; j++) begin
            if (row_flip[e][t] && i_commit_pair == SLOT_IDX_W'(p)
                && component[e] == count_t'(j)) begin
              running_change[p][j] ^= ROW_COEF[i_commit_m_sel][row_column[e][t][ROW_W-1:0]];
            end
            if (row_flip[e][t] && ing_column_valid[p] && ing_column_src[p] == i_commit_pair
                && row_column[e][t] == count_t'(j)) begin
              running_change[p][j] ^= COLUMN_COEF[i_commit_m_sel][component[e][ROW_W-1:0]];
            end
            if (column_flip[e][t] && ing_column_valid[p]
                && ing_column_src[p] == ing_column_src[i_commit_pair]
                && component[e] == count_t'(j)) begin
              running_change[p][j] ^= COLUMN_COEF[i_commit_m_sel][i_commit_pos[e][t][ROW_W-1:0]];
            end
            if (column_flip[e][t] && ing_has_rows[p]
                && ing_column_src[i_commit_pair] == SLOT_IDX_W'(p)
                && count_t'(i_commit_pos[e][t]) == count_t'(j)) begin
              running_change[p][j] ^= ROW_COEF[i_commit_m_sel][component[e][ROW_W-1:0]];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SLOTS; p++) begin
      running_r[p] <= (cleared[p] ? '0 : running_r[p]) ^ running_change[p];
    end
    running_delay_r <= running_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) running_tracked_r <= '0;
    else running_tracked_r <= tracked_r;
  end

  // COMPARED SYNDROMES
  // A proof can be limited to one pair entry or one index, which keeps its cone of logic small.
  logic [SLOTS-1:0][M_MAX-1:0] compared;

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < M_MAX; j++) begin
        compared[p][j] = (CHECK_PAIR < 0 || CHECK_PAIR == p) && (CHECK_INDEX < 0 || CHECK_INDEX == j);
      end
    end
  end

  // READ AND CHECK EXPECTATIONS
  logic  [E-1:0]                read_lanes;  // lanes of a tracked, compared read
  logic  [E-1:0]                read_want_1_r;
  logic  [E-1:0]                read_want_2_r;
  logic  [E-1:0][SYND_BITS-1:0] read_expect_1_r;
  logic  [E-1:0][SYND_BITS-1:0] read_expect_2_r;
  logic  [E-1:0][SYND_BITS-1:0] read_expect;
  logic  [  2:0]                check_want_r;
  logic  [  2:0]                check_expect_r;
  logic                         check_expect;
  logic                         check_compared;
  synd_t                        check_mask;

  always_comb begin
    read_expect = '0;
    read_lanes  = '0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int g = 0; g < M_MAX / E; g++) begin
        if (i_read_pair == SLOT_IDX_W'(p) && i_read_first[ROW_W-1:E_IDX_W] == (ROW_W - E_IDX_W)'(g)) begin
          for (int e = 0; e < E; e++) begin
            read_expect[e] = running_r[p][g*E+e];
            read_lanes[e]  = i_read_valid && tracked_r[p] && compared[p][g*E+e];
          end
        end
      end
    end
    check_mask = '0;
    check_mask[SYND_BITS-1] = 1'b1;
    for (int s = 0; s < NUM_S; s++) check_mask[s*GF_M+:GF_M] = {GF_M{i_check_synd_en[s]}};
    check_compared = 1'b0;
    for (int p = 0; p < SLOTS; p++) begin
      if (i_check_pair == SLOT_IDX_W'(p)) check_compared = tracked_r[p] && (&compared[p]);
    end
    check_expect = 1'b0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < M_MAX; j++) begin
        if (i_check_pair == SLOT_IDX_W'(p) && (running_r[p][j] & check_mask) != '0) begin
          check_expect = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_want_1_r <= '0;
      read_want_2_r <= '0;
      check_want_r  <= '0;
    end else begin
      read_want_1_r <= read_lanes;
      read_want_2_r <= read_want_1_r;
      check_want_r  <= {check_want_r[1:0], i_check_valid && check_compared};
    end
  end

  always_ff @(posedge i_clk) begin
    read_expect_1_r <= read_expect;
    read_expect_2_r <= read_expect_1_r;
    check_expect_r  <= {check_expect_r[1:0], check_expect};
  end

  // INPUT CONTRACT
  // Store: slots and mode in range, two different entries per beat.
  logic ingest_legal;
  // Scheduler: a block arrives in row order from row 0, and a first beat may cut the open one.
  logic ingest_order;
  // Scheduler: a linked block opens the entry that collected its predecessor's columns.
  logic ingest_link;
  // Scheduler: pair entries form a ring, and every block takes the next entry.
  logic ingest_ring;
  // Store: pair, mode, first component, neighbours and positions in range.
  // Engine: each flip carries the located element of its position.
  logic commit_legal;
  // Store: no commit lands on an entry cleared in the same cycle.
  logic commit_not_cleared;
  // Scheduler: a decode runs on a pair that exists, in its mode, and flips bits of its own blocks.
  // A position in an all-zero predecessor fails the decode.
  logic commit_pair;
  // Scheduler: a crossing names the entry that holds the other half of the flipped bit.
  logic commit_cross;
  // Store: reads and checks name an entry.
  logic request_legal;

  always_comb begin
    ingest_legal = !i_ingest_valid
        || (int'(i_ingest_slot) < SLOTS && int'(i_ingest_next_slot) < SLOTS
            && i_ingest_slot != i_ingest_next_slot && int'(i_ingest_m_sel) < M_NUM);

    if (!i_ingest_valid) ingest_order = 1'b1;
    else if (i_ingest_first) ingest_order = i_ingest_row == '0;
    else
      ingest_order = open_r && i_ingest_slot == open_slot_r && i_ingest_next_slot == open_next_r
          && i_ingest_m_sel == open_m_sel_r && (ROW_W + 1)'(i_ingest_row) == open_row_r;

    ingest_ring = !(i_ingest_valid && i_ingest_first)
        || ((!ring_valid_r || i_ingest_slot == ring_next_r)
            && i_ingest_next_slot == ((int'(i_ingest_slot) == SLOTS - 1) ? '0 : i_ingest_slot + 1'b1));

    ingest_link = 1'b1;
    for (int p = 0; p < SLOTS; p++) begin
      if (i_ingest_valid && i_ingest_first && !i_ingest_chain_start
          && i_ingest_slot == SLOT_IDX_W'(p) && tracked_r[p]) begin
        ingest_link = !has_rows_r[p] && column_valid_r[p] && i_ingest_m_sel == pair_m_sel_r[p];
      end
    end
  end

  always_comb begin
    commit_legal = int'(i_commit_pair) < SLOTS && int'(i_commit_m_sel) < M_NUM
        && i_commit_first[E_IDX_W-1:0] == '0 && count_t'(i_commit_first) < commit_m;
    if (i_commit_prev_valid) begin
      commit_legal &= int'(i_commit_prev) < SLOTS && i_commit_prev != i_commit_pair;
    end
    if (i_commit_next_valid) begin
      commit_legal &= int'(i_commit_next) < SLOTS && i_commit_next != i_commit_pair
          && !(i_commit_prev_valid && i_commit_prev == i_commit_next);
    end
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        if (i_commit_flip_valid[e][t]) begin
          commit_legal &= count_t'(i_commit_pos[e][t]) < 2 * commit_m
              && i_commit_element[e][t] == commit_elements[i_commit_pos[e][t]];
        end
        for (int u = t + 1; u < T_MAX; u++) begin
          if (i_commit_flip_valid[e][t] && i_commit_flip_valid[e][u]) begin
            commit_legal &= i_commit_pos[e][t] != i_commit_pos[e][u];
          end
        end
      end
    end
    commit_legal |= !i_commit_valid;

    commit_not_cleared = 1'b1;
    if (i_commit_valid && i_ingest_valid && i_ingest_first) begin
      if (i_commit_pair == i_ingest_next_slot
          || (i_ingest_chain_start && i_commit_pair == i_ingest_slot)
          || (i_commit_prev_valid && (i_commit_prev == i_ingest_next_slot
                                      || (i_ingest_chain_start && i_commit_prev == i_ingest_slot)))
          || (i_commit_next_valid && (i_commit_next == i_ingest_next_slot
                                      || (i_ingest_chain_start && i_commit_next == i_ingest_slot)))) begin
        commit_not_cleared = 1'b0;
      end
    end
  end

  always_comb begin
    commit_pair  = 1'b1;
    commit_cross = 1'b1;
    for (int p = 0; p < SLOTS; p++) begin
      if (i_commit_valid && i_commit_pair == SLOT_IDX_W'(p)) begin
        if (any_row_flip || any_column_flip) begin
          commit_pair &= ing_tracked[p] && i_commit_m_sel == ing_pair_m_sel[p];
        end
        if (any_row_flip) commit_pair &= ing_has_rows[p];
        if (any_column_flip) commit_pair &= ing_column_valid[p];

        // row-half flips cross into the entry collecting this pair's row block as columns
        for (int n = 0; n < SLOTS; n++) begin
          if (any_row_flip && ing_tracked[n] && ing_column_valid[n]
              && ing_column_src[n] == SLOT_IDX_W'(p)) begin
            commit_cross &= i_commit_next_valid && i_commit_next == SLOT_IDX_W'(n);
          end
          if (any_row_flip && i_commit_next_valid && i_commit_next == SLOT_IDX_W'(n)
              && ing_tracked[n]) begin
            commit_cross &= ing_column_valid[n] && ing_column_src[n] == SLOT_IDX_W'(p);
          end
        end

        // column-half flips cross into the entry whose rows are this pair's column block
        for (int r = 0; r < SLOTS; r++) begin
          if (any_column_flip && ing_column_src[p] == SLOT_IDX_W'(r) && ing_tracked[r]
              && ing_has_rows[r]) begin
            commit_cross &= i_commit_prev_valid && i_commit_prev == SLOT_IDX_W'(r);
          end
          if (any_column_flip && i_commit_prev_valid && i_commit_prev == SLOT_IDX_W'(r)
              && ing_tracked[r]) begin
            commit_cross &= ing_column_src[p] == SLOT_IDX_W'(r) && ing_has_rows[r];
          end
        end
      end
    end

    request_legal = (!i_read_valid || int'(i_read_pair) < SLOTS)
        && (!i_check_valid || int'(i_check_pair) < SLOTS);
  end

  logic contract_met;

  assign contract_met = ingest_legal && ingest_order && ingest_ring && ingest_link && commit_legal
      && commit_not_cleared && commit_pair && commit_cross && request_legal;

  // SHADOW INVARIANTS
  // True of every reachable shadow state. They are proved with the rest and make the induction
  // step start from a consistent shadow.
  logic shadow_consistent;

  always_comb begin
    shadow_consistent = 1'b1;
    for (int p = 0; p < SLOTS; p++) begin
      if (tracked_r[p]) begin
        shadow_consistent &= int'(pair_m_sel_r[p]) < M_NUM;
        if (has_rows_r[p]) shadow_consistent &= block_m_sel_r[p] == pair_m_sel_r[p];
        if (column_valid_r[p]) begin
          shadow_consistent &= int'(column_src_r[p]) < SLOTS && column_src_r[p] != SLOT_IDX_W'(p);
          shadow_consistent &= block_m_sel_r[column_src_r[p]] == pair_m_sel_r[p];
        end
        if (!has_rows_r[p]) shadow_consistent &= column_valid_r[p];
        for (int n = 0; n < SLOTS; n++) begin
          if (n != p && tracked_r[n] && column_valid_r[p] && column_valid_r[n]) begin
            shadow_consistent &= column_src_r[p] != column_src_r[n];
          end
        end
      end
    end
    if (open_r) begin
      shadow_consistent &= int'(open_slot_r) < SLOTS && int'(open_next_r) < SLOTS
          && open_slot_r != open_next_r && int'(open_m_sel_r) < M_NUM
          && has_rows_r[open_slot_r] && block_m_sel_r[open_slot_r] == open_m_sel_r
          && count_t'(open_row_r) < open_m;
      for (int v = 0; v < M_NUM; v++) begin
        if (open_m_sel_r == M_SEL_W'(v))
          shadow_consistent &= int'(open_row_r) % int'(ROWS_VALUE[v]) == 0;
      end
      for (int n = 0; n < SLOTS; n++) begin
        if (tracked_r[n] && column_valid_r[n] && column_src_r[n] == open_slot_r) begin
          shadow_consistent &= open_next_r == SLOT_IDX_W'(n);
        end
      end
      if (tracked_r[open_next_r]) begin
        shadow_consistent &= column_valid_r[open_next_r] && column_src_r[open_next_r] == open_slot_r
            && !has_rows_r[open_next_r];
      end
    end
  end

  // STORED SYNDROMES
  // An event lands in the store one cycle after the shadow takes it.
  logic stored_match;
  logic running_match;

  always_comb begin
    stored_match  = 1'b1;
    running_match = 1'b1;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < M_MAX; j++) begin
        if (compared[p][j] && running_tracked_r[p]) begin
          stored_match &= u_store.unit_synd[j][p] == running_delay_r[p][j];
        end
        if (compared[p][j] && tracked_r[p]) running_match &= running_r[p][j] == expected[p][j];
      end
    end
  end

  // CHECK PORT
  // The answer is also followed from the stored syndromes themselves, for every pair entry. This
  // needs no recomputation, so the proof of each index carries it to the check port.
  logic  [           2:0] check_port_valid_r;
  logic  [SLOT_IDX_W-1:0] check_port_pair_r;
  synd_t                  check_port_mask_r;
  logic  [           1:0] check_port_nonzero_r;
  logic                   check_port_nonzero;

  always_comb begin
    check_port_nonzero = 1'b0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < M_MAX; j++) begin
        if (check_port_pair_r == SLOT_IDX_W'(p) && (u_store.unit_synd[j][p] & check_port_mask_r) != '0) begin
          check_port_nonzero = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_port_valid_r <= '0;
    else check_port_valid_r <= {check_port_valid_r[1:0], i_check_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_check_valid) begin
      check_port_pair_r <= i_check_pair;
      check_port_mask_r <= check_mask;
    end
    check_port_nonzero_r <= {check_port_nonzero_r[0], check_port_nonzero};
  end

  // PROPERTIES
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (contract_met);
  end

  always_comb begin
    if (started_r) begin
      assert (shadow_consistent);
      if (CHECK_RECOMPUTE) assert (running_match);
      assert (stored_match);
      for (int e = 0; e < E; e++) begin
        assert (!read_out_valid || !read_want_2_r[e] || read_synd[e] == read_expect_2_r[e]);
      end
      assert (!check_out_valid || !check_want_r[2] || check_nonzero == check_expect_r[2]);
      assert (check_out_valid == check_port_valid_r[2]);
      assert (!check_out_valid || check_nonzero == check_port_nonzero_r[1]);
    end
  end

  // reached with both neighbours, a nonzero read and both check answers
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (commit_event && any_row_flip && any_column_flip && i_commit_next_valid
             && i_commit_prev_valid && has_rows_r[i_commit_pair] && column_valid_r[i_commit_pair]);
      cover (read_out_valid && read_want_2_r != '0 && read_expect_2_r != '0);
      cover (check_out_valid && check_port_nonzero_r[1] && tracked_r[check_port_pair_r]);
      cover (check_out_valid && !check_port_nonzero_r[1] && column_valid_r[check_port_pair_r]
             && has_rows_r[check_port_pair_r] && tracked_r[check_port_pair_r]);
    end
  end
`else
  a_ingest_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ingest_legal);
  a_ingest_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ingest_order);
  a_ingest_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ingest_ring);
  a_ingest_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ingest_link);
  a_commit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_legal);
  a_commit_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_not_cleared);
  a_commit_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_pair);
  a_commit_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_cross);
  a_request_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_legal);

  a_shadow_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_consistent);

  a_running_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !CHECK_RECOMPUTE || running_match)
  else $error("running syndromes differ from the recomputed ones");

  a_stored_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_match)
  else $error("stored syndromes differ from the recomputed ones");

  for (genvar e = 0; e < E; e++) begin : g_read_lane
    a_read_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !read_out_valid || !read_want_2_r[e] || read_synd[e] == read_expect_2_r[e]);
  end

  a_check_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_out_valid == check_port_valid_r[2]
      && (!check_out_valid || check_nonzero == check_port_nonzero_r[1])
      && (!check_out_valid || !check_want_r[2] || check_nonzero == check_expect_r[2]));

  a_read_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_lanes != '0 |-> ##2 read_out_valid && read_synd == $past(
      read_expect, 2
  ))
  else $error("read syndromes differ from the recomputed ones");

  a_check_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid |-> ##3 check_out_valid && check_nonzero == $past(
      check_port_nonzero, 2
  ))
  else $error("check answer differs from the stored syndromes");

  a_check_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check_valid && check_compared |-> ##3 check_out_valid
                                          && check_nonzero == $past(
      check_expect, 3
  ))
  else $error("check answer differs from the recomputed syndromes");
`endif

endmodule
