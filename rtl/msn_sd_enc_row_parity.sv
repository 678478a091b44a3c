// Row parity of the SD block, half sums registered one stage behind the information rows.
module msn_sd_enc_row_parity
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_advance,
    // Parity columns arrive cleared and are not read.
    // verilator lint_off UNUSEDSIGNAL
    input  sd_rows_t       i_rows,
    // verilator lint_on UNUSEDSIGNAL
    output sd_row_parity_t o_parity
);

  localparam int LOW_W = SD_K / 2;
  localparam int HIGH_W = SD_K - LOW_W;

  // Row bit c carries x^(254-c). Mask i selects the columns whose x^(254-c) mod g has bit i set,
  // and the even parity mask takes a column when that remainder has even weight.
  function automatic logic [SD_PAR_W-1:0][SD_K-1:0] row_masks();
    logic [SD_PAR_W-1:0][SD_K-1:0] masks;
    logic [SD_BCH_PAR_W:0] power;
    power = (SD_BCH_PAR_W + 1)'(1);
    masks = '0;
    for (int e = 0; e < SD_N - 1; e++) begin
      if (e >= SD_N - 1 - SD_K) begin
        for (int i = 0; i < SD_BCH_PAR_W; i++) masks[i][SD_N-2-e] = power[i];
        masks[SD_EXT][SD_N-2-e] = !(^power[SD_BCH_PAR_W-1:0]);
      end
      power = power << 1;
      if (power[SD_BCH_PAR_W]) power = power ^ SD_GEN_POLY;
    end
    return masks;
  endfunction

  localparam logic [SD_PAR_W-1:0][SD_K-1:0] ROW_MASK = row_masks();

  // HALF SUMS
  logic [SD_ROWS-1:0][1:0][SD_PAR_W-1:0] half_nxt;
  logic [SD_ROWS-1:0][1:0][SD_PAR_W-1:0] half_r;

  always_comb begin
    for (int k = 0; k < SD_ROWS; k++) begin
      for (int i = 0; i < SD_PAR_W; i++) begin
        half_nxt[k][0][i] = ^(i_rows[k][LOW_W-1:0] & ROW_MASK[i][LOW_W-1:0]);
        half_nxt[k][1][i] = ^(i_rows[k][SD_K-1:LOW_W] & ROW_MASK[i][SD_K-1:LOW_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) half_r <= half_nxt;
  end

  // ROW PARITY
  always_comb begin
    for (int k = 0; k < SD_ROWS; k++) o_parity[k] = half_r[k][0] ^ half_r[k][1];
  end

  if (HIGH_W < 1 || SD_ROWS * SD_N != BEAT_W) begin : g_size_check
    $error("SD rows do not fill a beat");
  end

endmodule
