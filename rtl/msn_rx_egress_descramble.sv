// Drops the parity columns of a block beat and descrambles its information bits.
module msn_rx_egress_descramble
  import msn_pkg::*;
#(
    parameter bit  BUILD_SD = 1'b0,
    parameter int  INFO_W   = 1964,  // most information bits in one beat
    parameter type side_t   = logic
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_srst,
    input  logic               i_valid,
    input  logic  [BEAT_W-1:0] i_data,
    input  mode_t              i_mode,
    input  logic               i_first,
    input  side_t              i_side,
    output logic               o_valid,
    output logic  [INFO_W-1:0] o_info,
    output side_t              o_side
);

  localparam int T_NUM = T_MAX - T_MIN + 1;
  localparam int NUM_MODES = BUILD_SD ? 1 : NUM_M * T_NUM;  // modes of the build
  localparam int INDEX_W = BUILD_SD ? 1 : $clog2(NUM_MODES);
  localparam code_e BUILD_CODE = BUILD_SD ? CODE_SD : CODE_HD;
  localparam int TABLE_N = INFO_W + SCR_LEN;

  // CONSTANT TABLES
  function automatic mode_t index_mode(int index);
    if (BUILD_SD) return MODE_RESET_SD;
    return '{t_sel: t_sel_e'(index % T_NUM), m_sel: m_sel_e'(index / T_NUM), code: CODE_HD};
  endfunction

  function automatic int beat_info(int index);
    return int'(mode_rows_per_beat(index_mode(index).m_sel) * mode_info_per_row(index_mode(index)));
  endfunction

  // Scrambler bit n0 + i as a combination of the 23 sequence bits from n0 on.
  function automatic logic [TABLE_N-1:0][SCR_LEN-1:0] scrambler_masks();
    logic [TABLE_N-1:0][SCR_LEN-1:0] masks;
    for (int i = 0; i < TABLE_N; i++) begin
      if (i < SCR_LEN) masks[i] = SCR_LEN'(1) << i;
      else masks[i] = masks[i-SCR_LEN] ^ masks[i-SCR_TAP];
    end
    return masks;
  endfunction

  localparam logic [TABLE_N-1:0][SCR_LEN-1:0] SCR_MASK = scrambler_masks();

  function automatic logic [NUM_MODES-1:0][SCR_LEN-1:0][SCR_LEN-1:0] jump_table();
    logic [NUM_MODES-1:0][SCR_LEN-1:0][SCR_LEN-1:0] jumps;
    for (int g = 0; g < NUM_MODES; g++) begin
      for (int j = 0; j < SCR_LEN; j++) jumps[g][j] = SCR_MASK[beat_info(g)+j];
    end
    return jumps;
  endfunction

  function automatic logic [NUM_MODES-1:0][INFO_W-1:0] info_mask_table();
    logic [NUM_MODES-1:0][INFO_W-1:0] masks;
    for (int g = 0; g < NUM_MODES; g++) begin
      for (int i = 0; i < INFO_W; i++) masks[g][i] = i < beat_info(g);
    end
    return masks;
  endfunction

  localparam logic [NUM_MODES-1:0][SCR_LEN-1:0][SCR_LEN-1:0] JUMP = jump_table();
  localparam logic [NUM_MODES-1:0][INFO_W-1:0] INFO_MASK = info_mask_table();

  // COMPACTION
  logic [INFO_W-1:0] compact[NUM_MODES];

  for (genvar g = 0; g < NUM_MODES; g++) begin : g_mode
    localparam mode_t MODE = index_mode(g);
    localparam int M = int'(mode_m(MODE.m_sel));
    localparam int ROWS = int'(mode_rows_per_beat(MODE.m_sel));
    localparam int K_INFO = int'(mode_info_per_row(MODE));

    logic [INFO_W-1:0] rows_packed;

    always_comb begin
      rows_packed = '0;
      for (int r = 0; r < ROWS; r++) rows_packed[r*K_INFO+:K_INFO] = i_data[r*M+:K_INFO];
    end

    assign compact[g] = rows_packed;
  end

  // MODE INDEX
  logic [INDEX_W-1:0] mode_index;

  if (BUILD_SD) begin : g_sd_index
    assign mode_index = '0;
  end else begin : g_hd_index
    assign mode_index = {i_mode.m_sel, 1'b0} + INDEX_W'(i_mode.m_sel) + INDEX_W'(i_mode.t_sel);
  end

  // DESCRAMBLE
  // The sequence restarts with all ones at the first beat and jumps one beat per step.
  logic [SCR_LEN-1:0] state_r;
  logic [SCR_LEN-1:0] state_now;
  logic [SCR_LEN-1:0] state_nxt;
  logic [ INFO_W-1:0] scramble;
  logic [ INFO_W-1:0] info_nxt;

  always_comb begin
    state_now = i_first ? '1 : state_r;
    for (int i = 0; i < INFO_W; i++) scramble[i] = ^(state_now & SCR_MASK[i]);
    for (int j = 0; j < SCR_LEN; j++) state_nxt[j] = ^(state_now & JUMP[mode_index][j]);
    info_nxt = (compact[mode_index] ^ scramble) & INFO_MASK[mode_index];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) o_valid <= 1'b0;
    else o_valid <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) state_r <= '1;
    else if (i_valid) state_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_info <= info_nxt;
      o_side <= i_side;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar g = 0; g < NUM_MODES; g++) begin : g_check
    initial assert (beat_info(g) <= INFO_W);
  end

  a_build_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_valid |-> mode_valid(
      i_mode
  ) && i_mode.code == BUILD_CODE);
`endif

endmodule
