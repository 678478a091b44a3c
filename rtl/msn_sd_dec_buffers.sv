// Soft block buffers of the SD decoder, read and written a band of 16 lines at a time.
module msn_sd_dec_buffers
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FILL, written a cycle after the beat
    input logic                              i_fill_valid,
    input sd_buf_t                           i_fill_buffer,
    input sd_beat_idx_t                      i_fill_beat,
    input logic         [SD_SOFT_BEAT_W-1:0] i_fill_data,

    // ISSUE, a cycle ahead of the read
    input  logic             i_read_valid,
    input  sd_buf_t          i_read_buffer,
    input  sd_band_t         i_read_band,
    input  logic             i_read_rows,
    input  logic             i_read_first,   // first half-iteration, whose W is read as 0
    output sd_band_samples_t o_samples,      // SD_READ_LATENCY cycles after the read
    output sd_band_soft_t    o_ext,

    // WRITE-BACK, controls a cycle ahead of the extrinsic values
    input logic          i_write_valid,
    input sd_buf_t       i_write_buffer,
    input sd_band_t      i_write_band,
    input logic          i_write_rows,
    input sd_band_soft_t i_write_ext
);

  localparam int TILE_SAMPLE_BITS = SD_TILE * SD_TILE * SD_SAMPLE_W;
  localparam int HALF_SAMPLE_BITS = TILE_SAMPLE_BITS / SD_HALF_TILES;
  localparam int TILE_SOFT_BITS = SD_TILE * SD_TILE * SD_SOFT_W;
  localparam int HALF_SOFT_BITS = TILE_SOFT_BITS / SD_HALF_TILES;

  typedef logic [SD_BANK_ADDR_W-1:0] bank_addr_t;

  function automatic bank_addr_t bank_addr(sd_buf_t buffer, sd_band_t tile_row);
    return SD_BANK_ADDR_W'(buffer) * SD_BANK_ADDR_W'(SD_TILES) + SD_BANK_ADDR_W'(tile_row);
  endfunction

  typedef logic [SD_TILES-1:0][SD_TILE-1:0][SD_SAMPLE_W-1:0] sample_segments_t;
  typedef logic [SD_TILES-1:0][SD_TILE-1:0][SD_SOFT_W-1:0] soft_segments_t;

  // FILL STAGE
  // A beat is written a cycle after it arrives, because its enable and address are decided in
  // the cycle of the beat and must be registered for each group of macros. Reads of a block
  // start long after its last beat, and a buffer reused behind its last reads is filled at least
  // one band behind them.
  logic       [SD_SOFT_BEAT_W-1:0] fill_data_r;
  sd_band_t                        fill_tile_row_r;
  sd_band_t                        fill_tile_row;
  bank_addr_t                      fill_addr;

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_data_r <= i_fill_data;
      fill_tile_row_r <= fill_tile_row;
    end
  end

  assign fill_tile_row = i_fill_beat[SD_BEAT_IDX_W-1:1];
  assign fill_addr = bank_addr(i_fill_buffer, fill_tile_row);

  // FILL ROTATION
  // Beat b fills half b mod 2 of tile row R = b / 2, and tile column C of it lands in bank (R + C) mod 16.
  sd_soft_beat_t                fill_beat;
  sd_soft_beat_t                fill_rotated;  // [row][bank]
  sd_half_tile_t [SD_BANKS-1:0] fill_word;

  assign fill_beat = sd_soft_beat_t'(fill_data_r);

  for (genvar k = 0; k < SD_ROWS; k++) begin : g_fill_row
    msn_sd_dec_rotate #(
        .WIDTH(SD_TILE * SD_SAMPLE_W)
    ) u_rotate (
        .i_data  (fill_beat[k]),
        .i_amount(-fill_tile_row_r),
        .o_data  (fill_rotated[k])
    );

  end

  always_comb begin
    for (int b = 0; b < SD_BANKS; b++) begin
      for (int k = 0; k < SD_ROWS; k++) fill_word[b][k] = fill_rotated[k][b];
    end
  end

  // READ ADDRESS
  // A row band reads tile row R in every bank, and a column band C reads tile row (b - C) mod 16 in bank b.
  bank_addr_t [SD_BANKS-1:0] read_addr;
  bank_addr_t [SD_BANKS-1:0] write_addr;

  sd_band_t read_tile_row;
  sd_band_t write_tile_row;

  always_comb begin
    for (int b = 0; b < SD_BANKS; b++) begin
      read_tile_row  = i_read_rows ? i_read_band : sd_band_t'(b) - i_read_band;
      write_tile_row = i_write_rows ? i_write_band : sd_band_t'(b) - i_write_band;
      read_addr[b]   = bank_addr(i_read_buffer, read_tile_row);
      write_addr[b]  = bank_addr(i_write_buffer, write_tile_row);
    end
  end

  // WRITE-BACK ROTATION
  // Bank b takes segment (b - band) mod 16 of every line, transposed for a column band.
  sd_band_t write_band_r;
  logic     write_rows_r;

  always_ff @(posedge i_clk) begin
    write_band_r <= i_write_band;
    write_rows_r <= i_write_rows;
  end

  soft_segments_t [SD_ENGINES-1:0] write_line;
  sd_tile_soft_t  [  SD_BANKS-1:0] write_word;

  for (genvar e = 0; e < SD_ENGINES; e++) begin : g_write_line
    msn_sd_dec_rotate #(
        .WIDTH(SD_TILE * SD_SOFT_W)
    ) u_rotate (
        .i_data  (i_write_ext[e]),
        .i_amount(-write_band_r),
        .o_data  (write_line[e])
    );
  end

  // The transposes are wiring and the direction selects whole tiles. Selecting entry by entry
  // gives the same logic but a simulation model many times larger. Each transpose loop covers
  // eight banks to stay within the default unroll limit of slang (4,000).
  localparam int HALF_BANKS = SD_BANKS / 2;

  sd_tile_soft_t [SD_BANKS-1:0] write_rows;  // [bank][line][entry]
  sd_tile_soft_t [SD_BANKS-1:0] write_columns;

  always_comb begin
    for (int b = 0; b < SD_BANKS; b++) begin
      for (int r = 0; r < SD_TILE; r++) write_rows[b][r] = write_line[r][b];
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_write_half
    always_comb begin
      for (int b = h * HALF_BANKS; b < (h + 1) * HALF_BANKS; b++) begin
        for (int r = 0; r < SD_TILE; r++) begin
          for (int c = 0; c < SD_TILE; c++) write_columns[b][r][c] = write_line[c][b][r];
        end
      end
    end
  end

  for (genvar b = 0; b < SD_BANKS; b++) begin : g_write_bank
    assign write_word[b] = write_rows_r ? write_rows[b] : write_columns[b];
  end

  // BANKS
  // Each RAM of a bank holds half a tile, lines 0 to 7 or 8 to 15, and is one group of 6
  // (samples) or 10 (W) macros with its own control registers.
  sd_tile_samples_t [SD_BANKS-1:0] read_samples;
  sd_tile_soft_t    [SD_BANKS-1:0] read_soft;

  for (genvar b = 0; b < SD_BANKS; b++) begin : g_bank
    logic [SD_HALF_TILES-1:0][HALF_SAMPLE_BITS-1:0] half_samples;
    logic [SD_HALF_TILES-1:0][  HALF_SOFT_BITS-1:0] half_soft;
    logic [SD_HALF_TILES-1:0][  HALF_SOFT_BITS-1:0] half_write;

    assign half_write = write_word[b];

    for (genvar h = 0; h < SD_HALF_TILES; h++) begin : g_half
      msn_sd_ram_group #(
          .DEPTH(SD_BANK_DEPTH),
          .WIDTH(HALF_SAMPLE_BITS)
      ) u_samples (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_wr_en  (i_fill_valid && i_fill_beat[0] == 1'(h)),
          .i_wr_addr(fill_addr),
          .i_rd_en  (i_read_valid),
          .i_rd_addr(read_addr[b]),
          .i_wr_data(fill_word[b]),
          .o_rd_data(half_samples[h])
      );

      msn_sd_ram_group #(
          .DEPTH(SD_BANK_DEPTH),
          .WIDTH(HALF_SOFT_BITS)
      ) u_ext (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_wr_en  (i_write_valid),
          .i_wr_addr(write_addr[b]),
          .i_rd_en  (i_read_valid),
          .i_rd_addr(read_addr[b]),
          .i_wr_data(half_write[h]),
          .o_rd_data(half_soft[h])
      );
    end

    assign read_samples[b] = sd_tile_samples_t'(half_samples);
    assign read_soft[b] = sd_tile_soft_t'(half_soft);
  end

  // READ ROTATION
  // The read registers follow the macro read, and the data registers the cycle after it.
  logic     read_valid_r;
  sd_band_t read_band_r;
  logic     read_rows_r;
  logic     read_first_r;
  logic     data_valid_r;
  sd_band_t data_band_r;
  logic     data_rows_r;
  logic     data_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read_valid;
      data_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_band_r  <= i_read_band;
    read_rows_r  <= i_read_rows;
    read_first_r <= i_read_first;
    data_band_r  <= read_band_r;
    data_rows_r  <= read_rows_r;
    data_first_r <= read_first_r;
  end

  sample_segments_t [SD_ENGINES-1:0] bank_samples;  // [engine][bank]
  soft_segments_t   [SD_ENGINES-1:0] bank_soft;
  sd_band_samples_t                  samples_nxt;
  sd_band_soft_t                     ext_nxt;
  sd_tile_samples_t [  SD_BANKS-1:0] column_samples;  // tiles transposed for a column band
  sd_tile_soft_t    [  SD_BANKS-1:0] column_soft;
  sd_tile_samples_t [  SD_BANKS-1:0] line_samples;  // [bank][engine][entry]
  sd_tile_soft_t    [  SD_BANKS-1:0] line_soft;

  for (genvar h = 0; h < 2; h++) begin : g_read_half
    always_comb begin
      for (int b = h * HALF_BANKS; b < (h + 1) * HALF_BANKS; b++) begin
        for (int r = 0; r < SD_TILE; r++) begin
          for (int c = 0; c < SD_TILE; c++) begin
            column_samples[b][r][c] = read_samples[b][c][r];
            column_soft[b][r][c]    = read_soft[b][c][r];
          end
        end
      end
    end
  end

  for (genvar b = 0; b < SD_BANKS; b++) begin : g_read_bank
    assign line_samples[b] = data_rows_r ? read_samples[b] : column_samples[b];
    assign line_soft[b] = data_first_r ? '0 : data_rows_r ? read_soft[b] : column_soft[b];
  end

  for (genvar e = 0; e < SD_ENGINES; e++) begin : g_read_line
    for (genvar b = 0; b < SD_BANKS; b++) begin : g_bank
      assign bank_samples[e][b] = line_samples[b][e];
      assign bank_soft[e][b] = line_soft[b][e];
    end

    msn_sd_dec_rotate #(
        .WIDTH(SD_TILE * SD_SAMPLE_W)
    ) u_rotate_samples (
        .i_data  (bank_samples[e]),
        .i_amount(data_band_r),
        .o_data  (samples_nxt[e])
    );

    msn_sd_dec_rotate #(
        .WIDTH(SD_TILE * SD_SOFT_W)
    ) u_rotate_ext (
        .i_data  (bank_soft[e]),
        .i_amount(data_band_r),
        .o_data  (ext_nxt[e])
    );
  end

  // The data registers load only with a read, so an idle engine sees no toggling inputs.
  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      o_samples <= samples_nxt;
      o_ext     <= ext_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A fill lands a cycle after its beat, so it must never meet a read of the same tile.
  logic                      fill_valid_r;
  bank_addr_t                fill_addr_r;
  bank_addr_t [SD_BANKS-1:0] read_addr_r;
  logic       [SD_BANKS-1:0] fill_meets_read;

  always_ff @(posedge i_clk) begin
    fill_valid_r <= i_fill_valid;
    fill_addr_r  <= fill_addr;
    read_addr_r  <= read_addr;
  end

  always_comb begin
    for (int b = 0; b < SD_BANKS; b++) fill_meets_read[b] = read_addr_r[b] == fill_addr_r;
  end

  a_fill_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fill_valid_r && read_valid_r |-> fill_meets_read == '0)
  else $error("fill of buffer address %0d meets its read", fill_addr_r);
`endif

endmodule
