// Spreads a beat's information bits over its rows and leaves the parity columns at zero.
module msn_frame_row_mapper
  import msn_pkg::*;
#(
    parameter int INFO_W = 1964
) (
    input  logic  [       INFO_W-1:0] i_info,
    input  mode_t                     i_mode,
    input  logic                      i_header,
    input  logic  [BEAT_ROWS_MAX-1:0] i_row_keep,  // SD rows that still hold information
    output logic  [       BEAT_W-1:0] o_data
);

  localparam int T_SEL_NUM = 4;
  localparam int M_SEL_NUM = 8;
  localparam mode_t SD_MODE = '{t_sel: T_2, m_sel: M_256, code: CODE_SD};
  localparam int SD_ROW_BITS = mode_m(SD_MODE.m_sel);
  localparam int SD_ROWS = mode_rows_per_beat(SD_MODE.m_sel);

  logic [T_SEL_NUM-1:0][M_SEL_NUM-1:0][BEAT_W-1:0] spread_hd;
  logic [BEAT_W-1:0] spread_sd;

  // HD ROWS
  for (genvar t = 0; t < T_SEL_NUM; t++) begin : g_t
    for (genvar m = 0; m < M_SEL_NUM; m++) begin : g_m
      localparam mode_t MODE = '{t_sel: t_sel_e'(t), m_sel: m_sel_e'(m), code: CODE_HD};
      if (mode_valid(MODE)) begin : g_valid
        localparam int ROW_BITS = mode_m(MODE.m_sel);
        localparam int ROW_INFO = mode_info_per_row(MODE);
        localparam int ROWS = mode_rows_per_beat(MODE.m_sel);
        if (ROWS * ROW_INFO > INFO_W) begin : g_size_check
          $error("information vector is narrower than a beat");
        end
        always_comb begin
          spread_hd[t][m] = '0;
          for (int k = 0; k < ROWS; k++) begin
            spread_hd[t][m][k*ROW_BITS+:ROW_INFO] = i_info[k*ROW_INFO+:ROW_INFO];
          end
        end
      end else begin : g_unused
        assign spread_hd[t][m] = '0;
      end
    end
  end

  // SD ROWS
  always_comb begin
    spread_sd = '0;
    for (int k = 0; k < SD_ROWS; k++) begin
      if (i_row_keep[k]) spread_sd[k*SD_ROW_BITS+:SD_K] = i_info[k*SD_K+:SD_K];
    end
  end

  // SELECT
  always_comb begin
    if (i_header) o_data = BEAT_W'(i_info[HDR_W-1:0]);
    else if (i_mode.code == CODE_SD) o_data = spread_sd;
    else o_data = spread_hd[i_mode.t_sel][i_mode.m_sel];
  end

  // ASSERTIONS
  if (SD_ROWS * SD_K > INFO_W || SD_ROWS * SD_ROW_BITS > BEAT_W) begin : g_sd_size_check
    $error("SD beat does not fit the information vector");
  end

endmodule
