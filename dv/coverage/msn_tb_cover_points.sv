// Cover points of the test plan on the HD top level, bound into msn_fec_hd by the coverage build.
module msn_tb_cover_points
  import msn_pkg::*;
#(
    parameter int E = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // TRANSMIT
    input logic                      i_tx_srst,
    input logic                      i_tx_tvalid,
    input logic                      i_tx_tready,
    input logic   [FIFO_LEVEL_W-1:0] i_ingress_level,
    input logic                      i_tx_frame_start,
    input mode_t                     i_tx_line_mode,
    input m_sel_e                    i_tx_active_m_sel,  // m of the set in force
    input logic                      i_tx_drain,
    input logic                      i_tx_pending,

    // RECEIVE
    input logic                   i_rx_srst,
    input logic                   i_rx_mode_valid,
    input mode_t                  i_rx_mode,
    input logic                   i_align_sync,
    input logic                   i_align_sync_gained,
    input logic  [           1:0] i_align_rotation,
    input logic                   i_align_frame_start,
    input logic  [LINE_POS_W-1:0] i_align_frame_pos,
    input logic                   i_align_loss,

    // ALIGNMENT WORD CHECK
    input logic               i_check_valid,
    input logic               i_check_en,
    input logic               i_check_good,
    input align_state_e       i_check_state,
    input logic         [2:0] i_check_bad,    // bad words in a row before this one

    // HEADER DECODER
    input logic       i_hdr_valid,
    input logic       i_hdr_ok,
    input logic [2:0] i_hdr_errors,

    // HD DECODER COMMITS
    input logic                               i_commit_valid,
    input logic                               i_commit_next_valid,
    input logic                               i_restart_hit,
    input m_sel_e                             i_commit_m_sel,
    input logic   [E-1:0][T_MAX-1:0]          i_commit_flip_valid,
    input logic   [E-1:0][T_MAX-1:0][ROW_W:0] i_commit_pos
);

  localparam int KEPT_BAD = 4;
  localparam int HDR_T = 3;

  function automatic logic hd_mode(mode_t mode, m_sel_e m_sel, t_sel_e t_sel);
    return mode.code == CODE_HD && mode.m_sel == m_sel && mode.t_sel == t_sel;
  endfunction

  // A flip in the row half of a component crosses into the next pair entry.
  logic commit_row_flip;

  always_comb begin
    commit_row_flip = 1'b0;
    for (int e = 0; e < E; e++) begin
      for (int t = 0; t < T_MAX; t++) begin
        if (i_commit_flip_valid[e][t] && int'(i_commit_pos[e][t]) >= int'(mode_m(i_commit_m_sel)))
          commit_row_flip = 1'b1;
      end
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // MODES
  cp_tx_mode_m256_t2 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_256, T_2));

  cp_tx_mode_m256_t3 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_256, T_3));

  cp_tx_mode_m256_t4 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_256, T_4));

  cp_tx_mode_m320_t2 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_320, T_2));

  cp_tx_mode_m320_t3 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_320, T_3));

  cp_tx_mode_m320_t4 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_320, T_4));

  cp_tx_mode_m384_t2 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_384, T_2));

  cp_tx_mode_m384_t3 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_384, T_3));

  cp_tx_mode_m384_t4 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_384, T_4));

  cp_tx_mode_m448_t2 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_448, T_2));

  cp_tx_mode_m448_t3 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_448, T_3));

  cp_tx_mode_m448_t4 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_448, T_4));

  cp_tx_mode_m512_t2 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_512, T_2));

  cp_tx_mode_m512_t3 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_512, T_3));

  cp_tx_mode_m512_t4 :
  cover property (i_tx_frame_start && hd_mode(i_tx_line_mode, M_512, T_4));

  cp_rx_mode_m256_t2 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_256, T_2));

  cp_rx_mode_m256_t3 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_256, T_3));

  cp_rx_mode_m256_t4 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_256, T_4));

  cp_rx_mode_m320_t2 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_320, T_2));

  cp_rx_mode_m320_t3 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_320, T_3));

  cp_rx_mode_m320_t4 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_320, T_4));

  cp_rx_mode_m384_t2 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_384, T_2));

  cp_rx_mode_m384_t3 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_384, T_3));

  cp_rx_mode_m384_t4 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_384, T_4));

  cp_rx_mode_m448_t2 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_448, T_2));

  cp_rx_mode_m448_t3 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_448, T_3));

  cp_rx_mode_m448_t4 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_448, T_4));

  cp_rx_mode_m512_t2 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_512, T_2));

  cp_rx_mode_m512_t3 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_512, T_3));

  cp_rx_mode_m512_t4 :
  cover property (i_rx_mode_valid && hd_mode(i_rx_mode, M_512, T_4));

  // DRAINS
  cp_drain_m_up :
  cover property (i_tx_drain && i_tx_active_m_sel > i_tx_line_mode.m_sel);

  cp_drain_m_down :
  cover property (i_tx_drain && i_tx_active_m_sel < i_tx_line_mode.m_sel);

  // The set that started the drain is already in force, so a set pending now was committed after it.
  cp_commit_in_drain :
  cover property (i_tx_drain && i_tx_pending);

  // ROTATIONS AND OFFSETS
  cp_rotation_0 :
  cover property (i_align_sync_gained && i_align_rotation == 2'd0);

  cp_rotation_90 :
  cover property (i_align_sync_gained && i_align_rotation == 2'd1);

  cp_rotation_180 :
  cover property (i_align_sync_gained && i_align_rotation == 2'd2);

  cp_rotation_270 :
  cover property (i_align_sync_gained && i_align_rotation == 2'd3);

  cp_offset_0 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(0));

  cp_offset_1 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(1));

  cp_offset_63 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(63));

  cp_offset_64 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(64));

  cp_offset_1215 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(1215));

  cp_offset_1216 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(1216));

  cp_offset_1279 :
  cover property (i_align_sync && i_align_frame_start && i_align_frame_pos == LINE_POS_W'(1279));

  // ALIGNMENT LOSS
  cp_loss_five_bad :
  cover property (i_align_loss);

  cp_sync_kept_four_bad :
  cover property (i_check_valid && i_check_en && i_check_good && i_check_state == ALIGN_SYNC
                  && i_check_bad == 3'(KEPT_BAD));

  // HEADER CODE
  cp_hdr_corrected_three :
  cover property (i_hdr_valid && i_hdr_ok && i_hdr_errors == 3'(HDR_T));

  cp_hdr_error :
  cover property (i_hdr_valid && !i_hdr_ok);

  // CHAIN RESTART
  cp_restart_crossing_drop :
  cover property (i_commit_valid && i_commit_next_valid && i_restart_hit && commit_row_flip);

  // SOFT RESETS
  cp_tx_srst_traffic :
  cover property (i_tx_srst && i_ingress_level != '0);

  cp_rx_srst_traffic :
  cover property (i_rx_srst && i_align_sync);

  // INGRESS THRESHOLD
  cp_tready_threshold :
  cover property (i_tx_tvalid && !i_tx_tready && !i_tx_srst);

endmodule
