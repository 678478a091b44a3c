// SD product-code constants and the encoder's column-state types.
package msn_sd_pkg;

  import msn_pkg::*;

  // COMPONENT CODE
  localparam int SD_BCH_PAR_W = SD_N - 1 - SD_K;  // degree of the generator
  localparam int SD_PAR_W = SD_BCH_PAR_W + 1;  // BCH parity and the even parity bit
  localparam int SD_EXT = SD_BCH_PAR_W;  // index of the even parity bit
  localparam int SD_X_ORDER = (1 << SD_GF_M) - 1;  // x^255 = 1 modulo the generator

  // BEATS
  // SD beats have the length of HD beats at m = 256, so the builder and gearbox need no SD case.
  localparam int SD_ROWS = mode_rows_per_beat(MODE_RESET_SD.m_sel);
  localparam int SD_BEATS = SD_N / SD_ROWS;
  localparam int SD_SPLIT_ROW = (SD_K / SD_ROWS) * SD_ROWS;  // beat with the last information row
  localparam int SD_LAST_ROW = SD_N - SD_ROWS;

  typedef logic [SD_ROWS-1:0][SD_N-1:0] sd_rows_t;  // entry k is row k of a beat, bit c column c
  typedef logic [SD_ROWS-1:0][SD_PAR_W-1:0] sd_row_parity_t;  // {even parity, remainder}
  typedef logic [SD_BCH_PAR_W-1:0][SD_N-1:0] sd_remainder_planes_t;  // plane i is bit i of every column

endpackage
