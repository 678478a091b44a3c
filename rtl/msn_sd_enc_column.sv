// Running column remainders of the SD block and the column parity rows they produce.
module msn_sd_enc_column
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_advance,
    input  logic     [ROW_W-1:0] i_s2_row,      // first row of the beat entering stage 3
    input  logic                 i_update,      // a block beat leaves stage 3
    input  sd_rows_t             i_rows,        // stage 3 rows, parity rows zero
    output sd_rows_t             o_parity_rows  // column parity in the rows past 238, else zero
);

  // CONSTANT TABLES
  function automatic logic [SD_BCH_PAR_W-1:0] times_x(logic [SD_BCH_PAR_W-1:0] value);
    logic [SD_BCH_PAR_W:0] wide;
    wide = {value, 1'b0};
    if (wide[SD_BCH_PAR_W]) wide = wide ^ SD_GEN_POLY;
    return wide[SD_BCH_PAR_W-1:0];
  endfunction

  function automatic logic [SD_BCH_PAR_W-1:0] x_power(int exponent);
    logic [SD_BCH_PAR_W-1:0] value;
    value = SD_BCH_PAR_W'(1);
    for (int i = 0; i < exponent; i++) value = times_x(value);
    return value;
  endfunction

  // Multiplication by x^shift. Mask i selects the remainder bits that feed bit i.
  function automatic logic [SD_BCH_PAR_W-1:0][SD_BCH_PAR_W-1:0] shift_masks(int shift);
    logic [SD_BCH_PAR_W-1:0][SD_BCH_PAR_W-1:0] masks;
    logic [SD_BCH_PAR_W-1:0] power;
    for (int j = 0; j < SD_BCH_PAR_W; j++) begin
      power = x_power(j + shift);
      for (int i = 0; i < SD_BCH_PAR_W; i++) masks[i][j] = power[i];
    end
    return masks;
  endfunction

  // Lane k of a beat is K-1-k rows before the end of the beat, so its bits carry x^(16+K-1-k).
  function automatic logic [SD_BCH_PAR_W-1:0][SD_ROWS-1:0] lane_masks();
    logic [SD_BCH_PAR_W-1:0][SD_ROWS-1:0] masks;
    logic [SD_BCH_PAR_W-1:0] power;
    for (int k = 0; k < SD_ROWS; k++) begin
      power = x_power(SD_BCH_PAR_W + SD_ROWS - 1 - k);
      for (int i = 0; i < SD_BCH_PAR_W; i++) masks[i][k] = power[i];
    end
    return masks;
  endfunction

  localparam logic [SD_BCH_PAR_W-1:0][SD_BCH_PAR_W-1:0] STEP_MASK = shift_masks(SD_ROWS);
  localparam logic [SD_BCH_PAR_W-1:0][SD_BCH_PAR_W-1:0] UNDO_MASK = shift_masks(SD_X_ORDER - 1);
  localparam logic [SD_BCH_PAR_W-1:0][SD_ROWS-1:0] LANE_MASK = lane_masks();
  localparam int SPLIT_BEAT = SD_SPLIT_ROW / SD_ROWS;
  localparam int PARITY_BEATS = SD_BEATS - SPLIT_BEAT;  // beats that carry column parity rows

  // ROW DECODE
  // The row of the stage 3 beat is decoded a cycle early, because the selects fan out to every
  // column.
  logic                    first_r;
  logic                    split_r;
  logic                    open_r;  // the beat still adds rows to the remainders
  logic [PARITY_BEATS-1:0] beat_hot_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      first_r <= i_s2_row == '0;
      split_r <= i_s2_row == ROW_W'(SD_SPLIT_ROW);
      open_r  <= i_s2_row <= ROW_W'(SD_SPLIT_ROW);
      for (int p = 0; p < PARITY_BEATS; p++) begin
        beat_hot_r[p] <= i_s2_row == ROW_W'((SPLIT_BEAT + p) * SD_ROWS);
      end
    end
  end

  // REMAINDER UPDATE
  // Rows 239 to 255 are zero here, so the split beat steps one row too far. Its result is
  // multiplied by x^-1, which leaves the remainder of rows 0 to 238 for the parity rows.
  logic                            load;
  sd_remainder_planes_t            remainder_r;
  sd_remainder_planes_t            remainder_in;
  sd_remainder_planes_t            stepped;
  sd_remainder_planes_t            remainder_nxt;
  logic                 [SD_N-1:0] parity_r;  // even parity of rows 0 to 238 in each column
  logic                 [SD_N-1:0] parity_nxt;

  assign load = i_update && open_r;

  always_comb begin
    remainder_in = first_r ? '0 : remainder_r;
    for (int i = 0; i < SD_BCH_PAR_W; i++) begin
      stepped[i] = '0;
      for (int j = 0; j < SD_BCH_PAR_W; j++) begin
        if (STEP_MASK[i][j]) stepped[i] = stepped[i] ^ remainder_in[j];
      end
      for (int k = 0; k < SD_ROWS; k++) begin
        if (LANE_MASK[i][k]) stepped[i] = stepped[i] ^ i_rows[k];
      end
    end
  end

  always_comb begin
    remainder_nxt = stepped;
    if (split_r) begin
      for (int i = 0; i < SD_BCH_PAR_W; i++) begin
        remainder_nxt[i] = '0;
        for (int j = 0; j < SD_BCH_PAR_W; j++) begin
          if (UNDO_MASK[i][j]) remainder_nxt[i] = remainder_nxt[i] ^ stepped[j];
        end
      end
    end
  end

  always_comb begin
    parity_nxt = first_r ? '0 : parity_r;
    for (int k = 0; k < SD_ROWS; k++) parity_nxt = parity_nxt ^ i_rows[k];
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      remainder_r <= remainder_nxt;
      parity_r    <= parity_nxt;
    end
  end

  // PARITY ROWS
  // Row 239 leaves with the split beat and comes from the update. The later rows come from the
  // held remainders, and row 255 adds their weight to the parity of the information rows.
  logic [SD_N-1:0] extended;

  always_comb begin
    extended = parity_r;
    for (int i = 0; i < SD_BCH_PAR_W; i++) extended = extended ^ remainder_r[i];
  end

  for (genvar k = 0; k < SD_ROWS; k++) begin : g_lane
    logic [PARITY_BEATS-1:0][SD_N-1:0] by_beat;

    for (genvar p = 0; p < PARITY_BEATS; p++) begin : g_beat
      localparam int ROW = (SPLIT_BEAT + p) * SD_ROWS + k;

      if (ROW == SD_K) begin : g_first_parity
        assign by_beat[p] = remainder_nxt[SD_BCH_PAR_W-1];
      end else if (ROW > SD_K && ROW < SD_N - 1) begin : g_parity
        assign by_beat[p] = remainder_r[SD_N-2-ROW];
      end else if (ROW == SD_N - 1) begin : g_extended
        assign by_beat[p] = extended;
      end else begin : g_information
        assign by_beat[p] = '0;
      end
    end

    always_comb begin
      o_parity_rows[k] = '0;
      for (int p = 0; p < PARITY_BEATS; p++) begin
        o_parity_rows[k] = o_parity_rows[k] | (by_beat[p] & {SD_N{beat_hot_r[p]}});
      end
    end
  end

  if (SD_SPLIT_ROW + SD_ROWS <= SD_K || SD_SPLIT_ROW > SD_K) begin : g_split_check
    $error("the split beat must hold rows 238 and 239");
  end

endmodule
