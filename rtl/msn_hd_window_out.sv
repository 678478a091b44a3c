// Output of the oldest block of the window.
module msn_hd_window_out
  import msn_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // The package holds the product value; the parameter lets a reduced build override it.
    parameter  int M_MAX     = 512,
    // verilator lint_on VARHIDDEN
    parameter  int SLOTS     = 9,
    localparam int TILE_W    = 64,
    localparam int TILES     = M_MAX / TILE_W,
    localparam int BAND_W    = $clog2(TILES),
    localparam int SLOT_ID_W = $clog2(SLOTS),
    localparam int BANKS     = BEAT_ROWS_MAX,
    localparam int COUNT_W   = $clog2(BANKS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic [SLOT_ID_W-1:0] i_slot,
    input mode_t i_mode,
    input logic i_uncorrectable,
    input rx_beat_t i_side,  // first ingest beat of the slot
    input logic [1:0] i_band_ready,
    input logic [1:0][BAND_W-1:0] i_band_index,
    input logic [1:0][TILE_W-1:0][M_MAX-1:0] i_band,
    output logic [1:0] o_release,
    output logic o_data_rd_en,
    output logic [SLOT_ID_W-1:0] o_data_rd_slot,
    output logic [ROW_W-1:0] o_data_rd_row,
    output logic [COUNT_W-1:0] o_data_rd_rows,
    input logic [BANKS-1:0][M_MAX-1:0] i_data_rows,
    output logic o_busy,
    output logic o_valid,
    output rx_beat_t o_beat,
    output logic [BEAT_W-1:0] o_data,
    output logic o_corr_valid,
    output logic o_corr_last,  // last beat of the block
    output logic [CNT_ADD_W-1:0] o_corr_ones,
    output logic [CNT_ADD_W-1:0] o_corr_zeros
);

  localparam int CHUNK_W = 64;
  localparam int CHUNKS = BEAT_W / CHUNK_W;
  localparam int CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int LEAD_W = 4;

  // The first beat waits for the longest fill of band 0 at any engine count and slot phase, so
  // every later beat follows one cycle after the one before and the output time is fixed.
  function automatic logic [LEAD_W-1:0] first_beat_lead(m_sel_e m_sel);
    case (m_sel)
      M_256:   return LEAD_W'(7);
      M_320:   return LEAD_W'(11);
      M_384:   return LEAD_W'(9);
      M_448:   return LEAD_W'(13);
      default: return LEAD_W'(11);
    endcase
  endfunction

  // BLOCK STATE
  logic                     active_r;
  logic     [SLOT_ID_W-1:0] slot_r;
  mode_t                    mode_r;
  logic                     uncorrectable_r;
  rx_beat_t                 side_r;
  logic     [      M_W-1:0] m_r;
  logic     [  COUNT_W-1:0] rows_r;
  logic     [      M_W-1:0] row_r;
  logic     [    ROW_W-1:0] row_end;
  logic     [      M_W-1:0] row_next;
  logic     [   LEAD_W-1:0] lead_r;
  logic                     issue;
  logic                     last_beat;
  logic                     bands_ready;

  assign row_next = row_r + M_W'(rows_r);
  assign row_end = ROW_W'(row_next - 1'b1);
  assign last_beat = (row_next >= m_r);
  assign issue = active_r && (lead_r == '0);

  assign bands_ready = i_band_ready[row_r[6]] && (i_band_index[row_r[6]] == row_r[6+:BAND_W]) &&
      i_band_ready[row_end[6]] && (i_band_index[row_end[6]] == row_end[6+:BAND_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      slot_r <= '0;
      mode_r <= MODE_RESET;
      uncorrectable_r <= 1'b0;
      side_r <= '0;
      m_r <= '0;
      rows_r <= '0;
      row_r <= '0;
      lead_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      slot_r <= i_slot;
      mode_r <= i_mode;
      uncorrectable_r <= i_uncorrectable;
      side_r <= i_side;
      m_r <= M_W'(mode_m(i_mode.m_sel));
      rows_r <= COUNT_W'(mode_rows_per_beat(i_mode.m_sel));
      row_r <= '0;
      lead_r <= first_beat_lead(i_mode.m_sel) - 1'b1;
    end else if (issue) begin
      row_r <= row_next;
      if (last_beat) begin
        active_r <= 1'b0;
      end
    end else if (lead_r != '0) begin
      lead_r <= lead_r - 1'b1;
    end
  end

  // BAND RELEASE
  always_comb begin
    o_release = '0;
    if (issue) begin
      if (row_end[5:0] == 6'd63) begin
        o_release[row_end[6]] = 1'b1;
      end
      if (row_end[6+:BAND_W] != row_r[6+:BAND_W]) begin
        o_release[row_r[6]] = 1'b1;
      end
    end
  end

  // DATA READ
  assign o_data_rd_en   = issue;
  assign o_data_rd_slot = slot_r;
  assign o_data_rd_row  = ROW_W'(row_r);
  assign o_data_rd_rows = rows_r;

  // FLIP ROWS
  // The rows of a beat are taken from the two aligned groups of BANKS band rows that hold them.
  // Selecting the groups first needs far fewer multiplexers than a separate select among all
  // band rows for every row of the beat.
  localparam int BAND_GROUPS = 2 * TILE_W / BANKS;
  localparam int GROUP_IDX_W = $clog2(BAND_GROUPS);
  localparam int ROW_IDX_W = $clog2(BANKS);

  logic [BAND_GROUPS-1:0][BANKS-1:0][M_MAX-1:0] band_groups;
  logic [GROUP_IDX_W-1:0]                       group_first;
  logic [GROUP_IDX_W-1:0]                       group_next;
  logic [    2*BANKS-1:0][M_MAX-1:0]            window_rows;
  logic [      BANKS-1:0][M_MAX-1:0]            flip_rows;

  assign band_groups = i_band;
  assign group_first = row_r[ROW_IDX_W+:GROUP_IDX_W];
  assign group_next  = group_first + 1'b1;
  assign window_rows = {band_groups[group_next], band_groups[group_first]};

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      if (COUNT_W'(k) < rows_r) begin
        flip_rows[k] = window_rows[(ROW_IDX_W+1)'(row_r[ROW_IDX_W-1:0])+(ROW_IDX_W+1)'(k)];
      end else begin
        flip_rows[k] = '0;
      end
    end
  end

  // BEAT PIPELINE
  logic                            valid_r;
  logic                            valid_rr;
  rx_beat_t                        beat_r;
  rx_beat_t                        beat_rr;
  logic     [BANKS-1:0][M_MAX-1:0] flip_rows_r;
  logic     [BANKS-1:0][M_MAX-1:0] flip_rows_rr;
  m_sel_e                          m_sel_r;
  m_sel_e                          m_sel_rr;
  rx_beat_t                        beat;

  always_comb begin
    beat = side_r;
    beat.first = (row_r == '0);
    beat.last = last_beat;
    beat.uncorrectable = side_r.uncorrectable || uncorrectable_r;
    beat.mode = mode_r;
    beat.row = ROW_W'(row_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      valid_rr <= 1'b0;
    end else begin
      valid_r  <= issue;
      valid_rr <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= beat;
    beat_rr <= beat_r;
    flip_rows_r <= flip_rows;
    flip_rows_rr <= flip_rows_r;
    m_sel_r <= mode_r.m_sel;
    m_sel_rr <= m_sel_r;
  end

  // BEAT PACKING
  logic [NUM_M-1:0][BEAT_W-1:0] packed_data;
  logic [NUM_M-1:0][BEAT_W-1:0] packed_flips;
  logic [BEAT_W-1:0] received;
  logic [BEAT_W-1:0] flips;

  for (genvar sel = 0; sel < NUM_M; sel++) begin : g_mode
    localparam int MW = M_MIN + 64 * sel;
    localparam int KR = mode_rows_per_beat(m_sel_e'(sel));

    always_comb begin
      packed_data[sel]  = '0;
      packed_flips[sel] = '0;
      for (int k = 0; k < KR; k++) begin
        packed_data[sel][k*MW+:MW]  = i_data_rows[k][MW-1:0];
        packed_flips[sel][k*MW+:MW] = flip_rows_rr[k][MW-1:0];
      end
    end
  end

  assign received = packed_data[m_sel_rr];
  assign flips = packed_flips[m_sel_rr];

  // OUTPUT BEAT
  logic [BEAT_W-1:0] received_r;
  logic [BEAT_W-1:0] flips_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_rr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_beat <= beat_rr;
    o_data <= received ^ flips;
    received_r <= received;
    flips_r <= flips;
  end

  // CORRECTED-BIT COUNTS
  logic                                    count_valid_r;
  logic                                    count_last_r;
  logic [   CHUNKS-1:0][CHUNK_COUNT_W-1:0] ones_chunk_r;
  logic [   CHUNKS-1:0][CHUNK_COUNT_W-1:0] zeros_chunk_r;
  logic [CNT_ADD_W-1:0]                    ones_sum;
  logic [CNT_ADD_W-1:0]                    zeros_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      o_corr_valid  <= 1'b0;
    end else begin
      count_valid_r <= o_valid;
      o_corr_valid  <= count_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      ones_chunk_r[c] <= CHUNK_COUNT_W'($countones(
          received_r[c*CHUNK_W+:CHUNK_W] & flips_r[c*CHUNK_W+:CHUNK_W]
      ));
      zeros_chunk_r[c] <= CHUNK_COUNT_W'($countones(
          ~received_r[c*CHUNK_W+:CHUNK_W] & flips_r[c*CHUNK_W+:CHUNK_W]
      ));
    end
    count_last_r <= o_beat.last;
  end

  always_comb begin
    ones_sum  = '0;
    zeros_sum = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      ones_sum  = ones_sum + CNT_ADD_W'(ones_chunk_r[c]);
      zeros_sum = zeros_sum + CNT_ADD_W'(zeros_chunk_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    o_corr_ones  <= ones_sum;
    o_corr_zeros <= zeros_sum;
    o_corr_last  <= count_last_r;
  end

  assign o_busy = active_r || valid_r || valid_rr || o_valid || count_valid_r || o_corr_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  band_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> bands_ready)
  else $error("beat at row %0d of block %0d is due before its band is filled", row_r, slot_r);

  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("output start while block %0d is still being read", slot_r);

  start_mode_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_mode.code == CODE_HD && i_mode.m_sel <= M_512)
  else $error("output start with mode %0h", i_mode);

  start_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> 32'(i_slot) < SLOTS)
  else $error("output start for slot %0d", i_slot);
`endif

endmodule
