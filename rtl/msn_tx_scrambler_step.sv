// Scrambler state advanced by one beat of information bits of the given mode.
module msn_tx_scrambler_step
  import msn_pkg::*;
(
    input  mode_t               i_mode,
    input  logic  [SCR_LEN-1:0] i_state,
    output logic  [SCR_LEN-1:0] o_state
);

  localparam int ROWS = BEAT_W;
  localparam int T_SEL_NUM = 4;
  localparam int M_SEL_NUM = 8;
  localparam mode_t SD_MODE = '{t_sel: T_2, m_sel: M_256, code: CODE_SD};

  typedef logic [ROWS-1:0][SCR_LEN-1:0] seq_rows_t;

  // Row n gives z at offset n from the state bits z_0 .. z_22.
  function automatic seq_rows_t seq_rows();
    seq_rows_t rows;
    for (int n = 0; n < ROWS; n++) begin
      if (n < SCR_LEN) rows[n] = SCR_LEN'(1) << n;
      else rows[n] = rows[n-SCR_LEN] ^ rows[n-SCR_TAP];
    end
    return rows;
  endfunction

  function automatic int beat_info(mode_t mode);
    return mode_rows_per_beat(mode.m_sel) * mode_info_per_row(mode);
  endfunction

  localparam seq_rows_t SEQ_ROWS = seq_rows();
  localparam int SD_STEP = beat_info(SD_MODE);

  logic [T_SEL_NUM-1:0][M_SEL_NUM-1:0][SCR_LEN-1:0] step_hd;
  logic [SCR_LEN-1:0] step_sd;

  // STEP PER MODE
  for (genvar t = 0; t < T_SEL_NUM; t++) begin : g_t
    for (genvar m = 0; m < M_SEL_NUM; m++) begin : g_m
      localparam mode_t MODE = '{t_sel: t_sel_e'(t), m_sel: m_sel_e'(m), code: CODE_HD};
      if (mode_valid(MODE)) begin : g_valid
        localparam int STEP = beat_info(MODE);
        if (STEP + SCR_LEN > ROWS) begin : g_size_check
          $error("scrambler row table is too short");
        end
        always_comb begin
          for (int i = 0; i < SCR_LEN; i++) begin
            step_hd[t][m][i] = ^(SEQ_ROWS[STEP+i] & i_state);
          end
        end
      end else begin : g_unused
        assign step_hd[t][m] = '0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SCR_LEN; i++) begin
      step_sd[i] = ^(SEQ_ROWS[SD_STEP+i] & i_state);
    end
  end

  assign o_state = (i_mode.code == CODE_SD) ? step_sd : step_hd[i_mode.t_sel][i_mode.m_sel];

  // ASSERTIONS
  if (SD_STEP + SCR_LEN > ROWS) begin : g_sd_size_check
    $error("scrambler row table is too short");
  end

endmodule
