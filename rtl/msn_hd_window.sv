// HD window store and block output.
module msn_hd_window
  import msn_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // The package holds the product value; the parameter lets a reduced build override it.
    parameter  int M_MAX     = 512,
    // verilator lint_on VARHIDDEN
    parameter  int E         = 64,
    parameter  int SLOTS     = 9,
    localparam int SLOT_ID_W = $clog2(SLOTS),
    localparam int POS_W     = ROW_W + 1
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // ingest
    input  logic                                           i_ingest_valid,
    input  rx_beat_t                                       i_ingest_beat,
    input  logic     [   BEAT_W-1:0]                       i_ingest_data,
    input  logic     [SLOT_ID_W-1:0]                       i_ingest_slot,
    // commits
    input  logic                                           i_commit_valid,
    input  logic     [SLOT_ID_W-1:0]                       i_commit_pair,
    input  logic     [SLOT_ID_W-1:0]                       i_commit_prev,        // prev(pair)
    input  logic     [    ROW_W-1:0]                       i_commit_first,
    input  logic     [        E-1:0][T_MAX-1:0]            i_commit_flip_valid,
    input  logic     [        E-1:0][T_MAX-1:0][POS_W-1:0] i_commit_pos,
    // output control
    input  logic                                           i_out_start,
    input  logic     [SLOT_ID_W-1:0]                       i_out_slot,
    input  mode_t                                          i_out_mode,
    input  logic                                           i_out_uncorrectable,
    input  logic                                           i_discard,            // slot left unread
    input  logic     [SLOT_ID_W-1:0]                       i_discard_slot,
    // output
    output logic                                           o_out_busy,
    output logic                                           o_out_valid,
    output rx_beat_t                                       o_out_beat,
    output logic     [   BEAT_W-1:0]                       o_out_data,
    output logic                                           o_corr_valid,
    output logic                                           o_corr_last,
    output logic     [CNT_ADD_W-1:0]                       o_corr_ones,
    output logic     [CNT_ADD_W-1:0]                       o_corr_zeros
);

  localparam int TILE_W = 64;
  localparam int TILE_BIT_W = $clog2(TILE_W);
  localparam int TILES = M_MAX / TILE_W;
  localparam int TILE_IDX_W = $clog2(TILES);
  localparam int LINES = 2 * TILE_W;
  localparam int LINE_W = $clog2(LINES);
  localparam int E_LOG = $clog2(E);
  localparam int FILL_GROUPS = LINES / E;
  localparam int FILL_GROUP_W = $clog2(FILL_GROUPS);
  localparam int GROUPS = M_MAX / LINES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int ADDR_W = $clog2(SLOTS * GROUPS);
  localparam int BANKS = BEAT_ROWS_MAX;
  localparam int COUNT_W = $clog2(BANKS + 1);

  if (TILE_W % E != 0) begin : g_engine_check
    $error("engine count %0d does not divide the tile width", E);
  end

  // SLOT SIDEBAND
  rx_beat_t [SLOTS-1:0] slot_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_side_r <= '0;
    end else if (i_ingest_valid && i_ingest_beat.first) begin
      slot_side_r[i_ingest_slot] <= i_ingest_beat;
    end
  end

  // INGEST
  logic                                         ingest_valid_r;
  logic   [    ROW_W-1:0]                       ingest_row_r;
  m_sel_e                                       ingest_m_sel_r;
  logic   [   BEAT_W-1:0]                       ingest_data_r;
  logic   [SLOT_ID_W-1:0]                       ingest_slot_r;
  logic   [    NUM_M-1:0][BANKS-1:0][M_MAX-1:0] ingest_rows_by_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ingest_valid_r <= 1'b0;
    end else begin
      ingest_valid_r <= i_ingest_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ingest_row_r   <= i_ingest_beat.row;
    ingest_m_sel_r <= i_ingest_beat.mode.m_sel;
    ingest_data_r  <= i_ingest_data;
    ingest_slot_r  <= i_ingest_slot;
  end

  for (genvar sel = 0; sel < NUM_M; sel++) begin : g_mode
    localparam int MW = M_MIN + 64 * sel;
    localparam int KR = mode_rows_per_beat(m_sel_e'(sel));

    always_comb begin
      ingest_rows_by_mode[sel] = '0;
      for (int k = 0; k < KR; k++) begin
        ingest_rows_by_mode[sel][k] = M_MAX'(ingest_data_r[k*MW+:MW]);
      end
    end
  end

  // DATA PLANE
  logic                            data_rd_en;
  logic [SLOT_ID_W-1:0]            data_rd_slot;
  logic [    ROW_W-1:0]            data_rd_row;
  logic [  COUNT_W-1:0]            data_rd_rows;
  logic [    BANKS-1:0][M_MAX-1:0] data_rows;

  msn_hd_window_data #(
      .M_MAX(M_MAX),
      .SLOTS(SLOTS)
  ) u_data (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (ingest_valid_r),
      .i_wr_slot(ingest_slot_r),
      .i_wr_row (ingest_row_r),
      .i_wr_rows(COUNT_W'(mode_rows_per_beat(ingest_m_sel_r))),
      .i_wr_data(ingest_rows_by_mode[ingest_m_sel_r]),
      .i_rd_en  (data_rd_en),
      .i_rd_slot(data_rd_slot),
      .i_rd_row (data_rd_row),
      .i_rd_rows(data_rd_rows),
      .o_rd_data(data_rows)
  );

  // COMMIT SPLIT
  // Stage 0 splits each position into plane, tile and bit using the m of the pair's own block.
  typedef struct packed {
    logic                  row_flip;
    logic                  col_flip;
    logic [TILE_IDX_W-1:0] tile;
    logic [TILE_BIT_W-1:0] bit_index;
  } flip_t;

  flip_t [E-1:0][T_MAX-1:0] flip_split;
  flip_t [E-1:0][T_MAX-1:0] flip_r;
  flip_t [E-1:0][T_MAX-1:0] flip_rr;
  flip_t [E-1:0][T_MAX-1:0] flip_rrr;
  logic [POS_W-1:0] commit_m;

  assign commit_m = POS_W'(mode_m(slot_side_r[i_commit_pair].mode.m_sel));

  always_comb begin
    for (int e = 0; e < E; e++) begin
      for (int k = 0; k < T_MAX; k++) begin
        logic             row_half;
        logic [ROW_W-1:0] offset;
        row_half = i_commit_pos[e][k] >= commit_m;
        offset = ROW_W'(row_half ? i_commit_pos[e][k] - commit_m : i_commit_pos[e][k]);
        flip_split[e][k].row_flip = i_commit_valid && i_commit_flip_valid[e][k] && row_half;
        flip_split[e][k].col_flip = i_commit_valid && i_commit_flip_valid[e][k] && !row_half;
        flip_split[e][k].tile = offset[TILE_BIT_W+:TILE_IDX_W];
        flip_split[e][k].bit_index = offset[TILE_BIT_W-1:0];
      end
    end
  end

  logic                    commit_valid_r;
  logic [FILL_GROUP_W-1:0] commit_group_r;
  logic [      ADDR_W-1:0] row_addr_r;
  logic [      ADDR_W-1:0] col_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_valid_r <= 1'b0;
      flip_r <= '0;
      flip_rr <= '0;
      flip_rrr <= '0;
    end else begin
      commit_valid_r <= i_commit_valid;
      flip_r <= flip_split;
      flip_rr <= flip_r;
      flip_rrr <= flip_rr;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_group_r <= i_commit_first[LINE_W-1:E_LOG];
    row_addr_r <= {i_commit_pair, i_commit_first[LINE_W+:GROUP_W]};
    col_addr_r <= {i_commit_prev, i_commit_first[LINE_W+:GROUP_W]};
  end

  // COMMIT READS AND MASKS
  // Line l belongs to engine l mod E and is used by slots with (j0 mod 128) / E = l / E. Masks
  // are decoded in stage 3, next to the write, so only the compact flip list is delayed.
  logic [LINES-1:0][TILES-1:0]             row_rd_en;
  logic [LINES-1:0][TILES-1:0]             col_rd_en;
  logic [LINES-1:0][TILES-1:0][TILE_W-1:0] row_mask;
  logic [LINES-1:0][TILES-1:0][TILE_W-1:0] col_mask;

  for (genvar l = 0; l < LINES; l++) begin : g_line
    localparam int ENGINE = l % E;

    logic                         line_busy;
    logic [T_MAX-1:0][ TILES-1:0] read_tile;
    logic [T_MAX-1:0][ TILES-1:0] mask_tile;
    logic [TILES-1:0]             row_read;
    logic [TILES-1:0]             col_read;
    logic [TILES-1:0][TILE_W-1:0] row_bits;
    logic [TILES-1:0][TILE_W-1:0] col_bits;

    assign line_busy = commit_valid_r && (commit_group_r == FILL_GROUP_W'(l / E));

    always_comb begin
      for (int k = 0; k < T_MAX; k++) begin
        read_tile[k] = TILES'(1) << flip_r[ENGINE][k].tile;
        mask_tile[k] = TILES'(1) << flip_rrr[ENGINE][k].tile;
      end
    end

    always_comb begin
      row_read = '0;
      col_read = '0;
      row_bits = '0;
      col_bits = '0;
      for (int t = 0; t < TILES; t++) begin
        for (int k = 0; k < T_MAX; k++) begin
          row_read[t] |= read_tile[k][t] && flip_r[ENGINE][k].row_flip;
          col_read[t] |= read_tile[k][t] && flip_r[ENGINE][k].col_flip;
          row_bits[t] |= TILE_W'(mask_tile[k][t] && flip_rrr[ENGINE][k].row_flip)
                         << flip_rrr[ENGINE][k].bit_index;
          col_bits[t] |= TILE_W'(mask_tile[k][t] && flip_rrr[ENGINE][k].col_flip)
                         << flip_rrr[ENGINE][k].bit_index;
        end
      end
    end

    assign row_rd_en[l] = row_read & {TILES{line_busy}};
    assign col_rd_en[l] = col_read & {TILES{line_busy}};
    assign row_mask[l]  = row_bits;
    assign col_mask[l]  = col_bits;
  end

  // BAND AND FILL
  logic                                               out_start;
  logic [            1:0]                             band_release;
  logic [FILL_GROUPS-1:0]                             row_fill_en;
  logic [FILL_GROUPS-1:0][    ADDR_W-1:0]             row_fill_addr;
  logic [      TILES-1:0]                             row_fill_tile_en;
  logic [FILL_GROUPS-1:0]                             col_fill_en;
  logic [FILL_GROUPS-1:0][    ADDR_W-1:0]             col_fill_addr;
  logic [      TILES-1:0]                             col_fill_tile_en;
  logic [            1:0]                             band_ready;
  logic [            1:0][TILE_IDX_W-1:0]             band_index;
  logic [            1:0][    TILE_W-1:0][ M_MAX-1:0] band;
  logic [      LINES-1:0][     TILES-1:0][TILE_W-1:0] row_rd_data;
  logic [      LINES-1:0][     TILES-1:0][TILE_W-1:0] col_rd_data;

  assign out_start = i_out_start;

  msn_hd_window_band #(
      .M_MAX(M_MAX),
      .E    (E),
      .SLOTS(SLOTS)
  ) u_band (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (out_start),
      .i_slot            (i_out_slot),
      .i_m_sel           (i_out_mode.m_sel),
      .i_commit_busy     (commit_valid_r),
      .i_commit_group    (commit_group_r),
      .i_release         (band_release),
      .i_row_rd          (row_rd_data),
      .i_col_rd          (col_rd_data),
      .o_row_fill_en     (row_fill_en),
      .o_row_fill_addr   (row_fill_addr),
      .o_row_fill_tile_en(row_fill_tile_en),
      .o_col_fill_en     (col_fill_en),
      .o_col_fill_addr   (col_fill_addr),
      .o_col_fill_tile_en(col_fill_tile_en),
      .o_ready           (band_ready),
      .o_band_index      (band_index),
      .o_band            (band)
  );

  // FLIP PLANES
  msn_hd_window_plane #(
      .LINES      (LINES),
      .TILES      (TILES),
      .TILE_W     (TILE_W),
      .SLOTS      (SLOTS),
      .GROUPS     (GROUPS),
      .FILL_GROUPS(FILL_GROUPS)
  ) u_row_plane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit_rd_en(row_rd_en),
      .i_commit_addr (row_addr_r),
      .i_commit_mask (row_mask),
      .i_fill_rd_en  (row_fill_en),
      .i_fill_addr   (row_fill_addr),
      .i_fill_tile_en(row_fill_tile_en),
      .i_clear_en    (i_discard),
      .i_clear_slot  (i_discard_slot),
      .o_rd_data     (row_rd_data)
  );

  msn_hd_window_plane #(
      .LINES      (LINES),
      .TILES      (TILES),
      .TILE_W     (TILE_W),
      .SLOTS      (SLOTS),
      .GROUPS     (GROUPS),
      .FILL_GROUPS(FILL_GROUPS)
  ) u_col_plane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit_rd_en(col_rd_en),
      .i_commit_addr (col_addr_r),
      .i_commit_mask (col_mask),
      .i_fill_rd_en  (col_fill_en),
      .i_fill_addr   (col_fill_addr),
      .i_fill_tile_en(col_fill_tile_en),
      .i_clear_en    (i_discard),
      .i_clear_slot  (i_discard_slot),
      .o_rd_data     (col_rd_data)
  );

  // OUTPUT
  msn_hd_window_out #(
      .M_MAX(M_MAX),
      .SLOTS(SLOTS)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (out_start),
      .i_slot         (i_out_slot),
      .i_mode         (i_out_mode),
      .i_uncorrectable(i_out_uncorrectable),
      .i_side         (slot_side_r[i_out_slot]),
      .i_band_ready   (band_ready),
      .i_band_index   (band_index),
      .i_band         (band),
      .o_release      (band_release),
      .o_data_rd_en   (data_rd_en),
      .o_data_rd_slot (data_rd_slot),
      .o_data_rd_row  (data_rd_row),
      .o_data_rd_rows (data_rd_rows),
      .i_data_rows    (data_rows),
      .o_busy         (o_out_busy),
      .o_valid        (o_out_valid),
      .o_beat         (o_out_beat),
      .o_data         (o_out_data),
      .o_corr_valid   (o_corr_valid),
      .o_corr_last    (o_corr_last),
      .o_corr_ones    (o_corr_ones),
      .o_corr_zeros   (o_corr_zeros)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  commit_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_valid |-> i_commit_first[E_LOG-1:0] == '0 &&
                                      POS_W'(i_commit_first) < commit_m)
  else $error("commit first component %0d", i_commit_first);

  commit_pair_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_valid |-> i_commit_pair != i_commit_prev &&
                                      32'(i_commit_pair) < SLOTS && 32'(i_commit_prev) < SLOTS)
  else $error("commit pair %0d with predecessor %0d", i_commit_pair, i_commit_prev);

  // A commit is a read-modify-write of its flip words with no forwarding, so a word touched by
  // one commit must not be touched by another within the next two cycles. A word is named by
  // its plane, its block slot, the component group first / E, the engine and the tile.
  localparam int BLOCK_W = ROW_W - E_LOG;
  localparam int HISTORY = 2;

  logic  [HISTORY:1]                           hist_valid_r;
  logic  [HISTORY:1][SLOT_ID_W-1:0]            hist_pair_r;
  logic  [HISTORY:1][SLOT_ID_W-1:0]            hist_prev_r;
  logic  [HISTORY:1][  BLOCK_W-1:0]            hist_block_r;
  flip_t [HISTORY:1][        E-1:0][T_MAX-1:0] hist_flip_r;
  logic                                        word_clash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      hist_valid_r <= {hist_valid_r[HISTORY-1:1], i_commit_valid};
    end
    hist_pair_r  <= {hist_pair_r[HISTORY-1:1], i_commit_pair};
    hist_prev_r  <= {hist_prev_r[HISTORY-1:1], i_commit_prev};
    hist_block_r <= {hist_block_r[HISTORY-1:1], i_commit_first[ROW_W-1:E_LOG]};
    hist_flip_r  <= {hist_flip_r[HISTORY-1:1], flip_split};
  end

  always_comb begin
    word_clash = 1'b0;
    for (int d = 1; d <= HISTORY; d++) begin
      if (i_commit_valid && hist_valid_r[d] && hist_block_r[d] == i_commit_first[ROW_W-1:E_LOG])
      begin
        for (int e = 0; e < E; e++) begin
          for (int k = 0; k < T_MAX; k++) begin
            for (int h = 0; h < T_MAX; h++) begin
              if (flip_split[e][k].tile == hist_flip_r[d][e][h].tile) begin
                word_clash |= flip_split[e][k].row_flip && hist_flip_r[d][e][h].row_flip
                    && i_commit_pair == hist_pair_r[d];
                word_clash |= flip_split[e][k].col_flip && hist_flip_r[d][e][h].col_flip
                    && i_commit_prev == hist_prev_r[d];
              end
            end
          end
        end
      end
    end
  end

  flip_word_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !word_clash)
  else
    $error(
        "commit to slot %0d / %0d, components from %0d, touches a flip word again",
        i_commit_pair,
        i_commit_prev,
        i_commit_first
    );

  for (genvar e = 0; e < E; e++) begin : g_pos_check
    for (genvar k = 0; k < T_MAX; k++) begin : g_flip
      commit_pos_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       i_commit_valid && i_commit_flip_valid[e][k] |->
                       {1'b0, i_commit_pos[e][k]} < {commit_m, 1'b0})
      else $error("engine %0d flip %0d at %0d outside the component", e, k, i_commit_pos[e][k]);
    end
  end
`endif

endmodule
