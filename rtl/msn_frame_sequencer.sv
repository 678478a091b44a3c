// Frame sequence of the transmitter.
module msn_frame_sequencer
  import msn_pkg::*;
#(
    parameter mode_t RESET_MODE = MODE_RESET,
    parameter int INFO_CNT_W = 11,
    parameter int ROWS_W = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_srst,
    input  mode_t                          i_active_mode,
    input  logic                           i_active_prbs,
    input  logic        [FIFO_LEVEL_W-1:0] i_level,
    input  logic                           i_issue,
    output hdr_fields_t                    o_fields,
    output logic                           o_prbs,
    output logic        [      SLOT_W-1:0] o_count,
    output logic        [      SLOT_W-1:0] o_slots,
    output logic        [  INFO_CNT_W-1:0] o_info_bits,
    output logic        [      ROWS_W-1:0] o_rows,
    output logic        [       ROW_W-1:0] o_last_row,
    output logic                           o_drain,
    output mode_t                          o_line_mode
);

  // MODE TABLES
  localparam int T_SEL_NUM = 4;
  localparam int M_SEL_NUM = 8;
  localparam mode_t SD_MODE = '{t_sel: T_2, m_sel: M_256, code: CODE_SD};

  typedef logic [T_SEL_NUM-1:0][M_SEL_NUM-1:0][INFO_CNT_W-1:0] info_table_t;
  typedef logic [M_SEL_NUM-1:0][ROW_W-1:0] row_table_t;

  function automatic int beat_info(mode_t mode);
    return mode_rows_per_beat(mode.m_sel) * mode_info_per_row(mode);
  endfunction

  function automatic info_table_t info_table();
    info_table_t bits;
    mode_t mode;
    bits = '0;
    for (int t = 0; t < T_SEL_NUM; t++) begin
      for (int m = 0; m < M_SEL_NUM; m++) begin
        mode = '{t_sel: t_sel_e'(t), m_sel: m_sel_e'(m), code: CODE_HD};
        if (mode_valid(mode)) bits[t][m] = INFO_CNT_W'(beat_info(mode));
      end
    end
    return bits;
  endfunction

  function automatic row_table_t last_row_table();
    row_table_t rows;
    rows = '0;
    for (int m = 0; m <= int'(M_512); m++) begin
      rows[m] = ROW_W'(mode_m(m_sel_e'(m)) - mode_rows_per_beat(m_sel_e'(m)));
    end
    return rows;
  endfunction

  localparam info_table_t BEAT_INFO = info_table();
  localparam row_table_t LAST_ROW = last_row_table();
  localparam logic [INFO_CNT_W-1:0] SD_BEAT_INFO = INFO_CNT_W'(beat_info(SD_MODE));

  // SEQUENCE STATE
  logic started_r;
  logic [MFI_W-1:0] mfi_r;
  mode_t line_mode_r;
  mode_t target_mode_r;
  logic [DRAIN_W-1:0] drain_left_r;
  logic prev_drain_r;  // the last frame sent was a drain frame

  mode_t frame_mode;
  logic frame_chain;
  logic frame_is_drain;
  logic [DRAIN_W-1:0] frame_drain;
  mode_t frame_next_mode;
  mode_t line_mode_nxt;
  mode_t target_mode_nxt;
  logic [DRAIN_W-1:0] drain_left_nxt;
  logic [SLOT_W-1:0] count_max;
  logic [SLOT_W-1:0] count_cap;

  // NEXT FRAME
  // A set that changes the mode starts the drain in the old mode. The first frame
  // after a reset takes the active mode directly, since nothing has been sent yet.
  always_comb begin
    frame_mode      = line_mode_r;
    frame_chain     = 1'b0;
    frame_is_drain  = 1'b0;
    frame_drain     = '0;
    frame_next_mode = line_mode_r;
    line_mode_nxt   = line_mode_r;
    target_mode_nxt = target_mode_r;
    drain_left_nxt  = drain_left_r;
    if (!started_r) begin
      frame_mode      = i_active_mode;
      frame_chain     = 1'b1;
      frame_next_mode = i_active_mode;
      line_mode_nxt   = i_active_mode;
    end else if (drain_left_r != '0) begin
      frame_is_drain  = 1'b1;
      frame_drain     = drain_left_r;
      frame_next_mode = target_mode_r;
      drain_left_nxt  = drain_left_r - DRAIN_W'(1);
    end else if (prev_drain_r) begin
      frame_mode      = target_mode_r;
      frame_chain     = 1'b1;
      frame_next_mode = target_mode_r;
      line_mode_nxt   = target_mode_r;
    end else if (i_active_mode != line_mode_r) begin
      frame_is_drain  = 1'b1;
      frame_drain     = DRAIN_W'(DRAIN_FRAMES);
      frame_next_mode = i_active_mode;
      target_mode_nxt = i_active_mode;
      drain_left_nxt  = DRAIN_W'(DRAIN_FRAMES - 1);
    end
  end

  assign o_fields = '{
          reserved: '0,
          next_mode: frame_next_mode,
          drain: frame_drain,
          chain_start: frame_chain,
          mode: frame_mode,
          mfi: mfi_r
      };

  // PAYLOAD COUNT
  assign o_slots = SLOT_W'(mode_slots(frame_mode));
  assign count_max = SLOT_W'(mode_count_max(frame_mode));
  assign count_cap = (o_slots < count_max) ? o_slots : count_max;
  assign o_prbs = i_active_prbs && !frame_is_drain;

  always_comb begin
    if (frame_is_drain) o_count = '0;
    else if (o_prbs) o_count = count_cap;
    else if (i_level < FIFO_LEVEL_W'(count_cap)) o_count = SLOT_W'(i_level);
    else o_count = count_cap;
  end

  // BEAT GEOMETRY
  assign o_info_bits = (frame_mode.code == CODE_SD) ? SD_BEAT_INFO
                                                    : BEAT_INFO[frame_mode.t_sel][frame_mode.m_sel];
  assign o_rows = ROWS_W'(mode_rows_per_beat(frame_mode.m_sel));
  assign o_last_row = LAST_ROW[frame_mode.m_sel];

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      started_r     <= 1'b0;
      mfi_r         <= '0;
      line_mode_r   <= RESET_MODE;
      target_mode_r <= RESET_MODE;
      drain_left_r  <= '0;
      prev_drain_r  <= 1'b0;
    end else if (i_issue) begin
      started_r     <= 1'b1;
      mfi_r         <= mfi_r + MFI_W'(1);
      line_mode_r   <= line_mode_nxt;
      target_mode_r <= target_mode_nxt;
      drain_left_r  <= drain_left_nxt;
      prev_drain_r  <= frame_is_drain;
    end
  end

  assign o_drain = prev_drain_r;
  assign o_line_mode = line_mode_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_issue |-> o_count <= o_slots && o_count <= count_max);

  a_drain_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_issue && frame_is_drain |-> o_count == '0);

  a_mode_through_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_issue && started_r && frame_mode != line_mode_r |-> prev_drain_r && frame_chain);
`endif

endmodule
