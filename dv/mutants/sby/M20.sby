[tasks]
hd
sd

[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc bitwuzla

[script]
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_aligner.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_aligner
hd: hierarchy -top msn_rx_aligner
hd: proc
hd: flatten
hd: opt_clean
hd: expose -dff
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_aligner.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_aligner
sd: hierarchy -top msn_rx_aligner
sd: proc
sd: flatten
sd: opt_clean
sd: expose -dff
rename msn_rx_aligner gold
design -save gold
design -reset
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_aligner.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_aligner
hd: hierarchy -top msn_rx_aligner
hd: proc
hd: flatten
hd: opt_clean
hd: expose -dff -cut w:* x:* %d w:check_en_r2 %d w:check_en_r3 %d w:check_en_r4 %d
hd: expose -dff
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_aligner.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_aligner
sd: hierarchy -top msn_rx_aligner
sd: proc
sd: flatten
sd: opt_clean
sd: expose -dff -cut w:* x:* %d w:check_en_r2 %d w:check_en_r3 %d w:check_en_r4 %d
sd: expose -dff
rename msn_rx_aligner gate
design -save gate
design -reset
design -copy-from gold gold
design -copy-from gate gate
hd: read_verilog -sv -formal miter_hd.sv
sd: read_verilog -sv -formal miter_sd.sv
hierarchy -top msn_seq_miter
proc
flatten
opt_clean
opt_mem
memory_map
setundef -init -zero
opt -full
prep -top msn_seq_miter

[file miter_hd.sv]
module msn_seq_miter (
    input wire i_clk,
    input wire i_rst_n,
    input wire i_srst,
    input wire [1279:0] i_line_data,
    input wire i_line_valid,
    input wire [3:0] i_tol,
    input wire i_len_update,
    input wire [2:0] i_len_m_sel
);

  wire [1279:0] gold_o_data;
  wire gold_o_valid;
  wire gold_o_frame_start;
  wire [10:0] gold_o_frame_pos;
  wire gold_o_sync;
  wire [2:0] gold_o_m_sel;
  wire [1:0] gold_o_state;
  wire [1:0] gold_o_rotation;
  wire gold_o_loss;
  wire gold_o_sync_gained;
  wire [1279:0] gold_word_r1;
  wire gold_valid_r1;
  wire [8:0] gold_idx_r1;
  wire [8:0] gold_next_idx_r;
  wire [125:0] gold_tail_r;
  wire gold_u_hunt_o_hit;
  wire [10:0] gold_u_hunt_o_pos;
  wire [1:0] gold_u_hunt_o_rot;
  wire gold_u_hunt_o_inside_hit;
  wire [10:0] gold_u_hunt_o_inside_pos;
  wire [1:0] gold_u_hunt_o_inside_rot;
  wire [1279:0] gold_u_hunt_hit_r2;
  wire [2559:0] gold_u_hunt_hit_rot_r2;
  wire [19:0] gold_u_hunt_group_any_r3;
  wire [159:0] gold_u_hunt_group_data_r3;
  wire gold_u_hunt_inside_first_r3;
  wire [1:0] gold_u_hunt_inside_first_rot_r3;
  wire gold_u_check_o_good;
  wire [19:0] gold_u_check_coarse_sel_r;
  wire [5:0] gold_u_check_fine_r;
  wire gold_u_check_invert_r;
  wire [126:0] gold_u_check_slice_r2;
  wire [5:0] gold_u_check_fine_r2;
  wire gold_u_check_invert_r2;
  wire gold_u_check_g_quadrature_quadrature_r;
  wire [31:0] gold_u_check_byte_count_r3;
  wire [1279:0] gold_word_r2;
  wire [1279:0] gold_word_r3;
  wire [1279:0] gold_word_r4;
  wire [8:0] gold_idx_r2;
  wire [8:0] gold_idx_r3;
  wire [8:0] gold_idx_r4;
  wire gold_valid_r2;
  wire gold_valid_r3;
  wire gold_valid_r4;
  wire gold_check_en_r2;
  wire gold_check_en_r3;
  wire gold_check_en_r4;
  wire gold_u_ctrl_o_target_valid;
  wire [8:0] gold_u_ctrl_o_target_idx;
  wire [10:0] gold_u_ctrl_o_target_pos;
  wire [1:0] gold_u_ctrl_o_target_rot;
  wire gold_u_ctrl_o_valid;
  wire gold_u_ctrl_o_frame_start;
  wire [10:0] gold_u_ctrl_o_frame_pos;
  wire gold_u_ctrl_o_loss;
  wire gold_u_ctrl_o_sync_gained;
  wire [1:0] gold_u_ctrl_state_r;
  wire [1:0] gold_u_ctrl_rot_r;
  wire [2:0] gold_u_ctrl_m_try_r;
  wire [19:0] gold_u_ctrl_anchor_r;
  wire gold_u_ctrl_target_valid_r;
  wire [19:0] gold_u_ctrl_target_r;
  wire [2:0] gold_u_ctrl_bad_r;
  wire [2:0] gold_u_ctrl_frame_m_r;
  wire gold_u_ctrl_len_pending_r;
  wire gold_u_ctrl_resume_r;
  wire [2:0] gold_u_ctrl_len_m_r;
  wire [1279:0] gate_o_data;
  wire gate_o_valid;
  wire gate_o_frame_start;
  wire [10:0] gate_o_frame_pos;
  wire gate_o_sync;
  wire [2:0] gate_o_m_sel;
  wire [1:0] gate_o_state;
  wire [1:0] gate_o_rotation;
  wire gate_o_loss;
  wire gate_o_sync_gained;
  wire [1279:0] gate_word_r1;
  wire gate_valid_r1;
  wire [8:0] gate_idx_r1;
  wire [8:0] gate_next_idx_r;
  wire [125:0] gate_tail_r;
  wire gate_u_hunt_o_hit;
  wire [10:0] gate_u_hunt_o_pos;
  wire [1:0] gate_u_hunt_o_rot;
  wire gate_u_hunt_o_inside_hit;
  wire [10:0] gate_u_hunt_o_inside_pos;
  wire [1:0] gate_u_hunt_o_inside_rot;
  wire [1279:0] gate_u_hunt_hit_r2;
  wire [2559:0] gate_u_hunt_hit_rot_r2;
  wire [19:0] gate_u_hunt_group_any_r3;
  wire [159:0] gate_u_hunt_group_data_r3;
  wire gate_u_hunt_inside_first_r3;
  wire [1:0] gate_u_hunt_inside_first_rot_r3;
  wire gate_u_check_o_good;
  wire [19:0] gate_u_check_coarse_sel_r;
  wire [5:0] gate_u_check_fine_r;
  wire gate_u_check_invert_r;
  wire [126:0] gate_u_check_slice_r2;
  wire [5:0] gate_u_check_fine_r2;
  wire gate_u_check_invert_r2;
  wire gate_u_check_g_quadrature_quadrature_r;
  wire [31:0] gate_u_check_byte_count_r3;
  wire [1279:0] gate_word_r2;
  wire [1279:0] gate_word_r3;
  wire [1279:0] gate_word_r4;
  wire [8:0] gate_idx_r2;
  wire [8:0] gate_idx_r3;
  wire [8:0] gate_idx_r4;
  wire gate_valid_r2;
  wire gate_valid_r3;
  wire gate_valid_r4;
  wire gate_check_en_r2;
  wire gate_check_en_r3;
  wire gate_check_en_r4;
  wire gate_u_ctrl_o_target_valid;
  wire [8:0] gate_u_ctrl_o_target_idx;
  wire [10:0] gate_u_ctrl_o_target_pos;
  wire [1:0] gate_u_ctrl_o_target_rot;
  wire gate_u_ctrl_o_valid;
  wire gate_u_ctrl_o_frame_start;
  wire [10:0] gate_u_ctrl_o_frame_pos;
  wire gate_u_ctrl_o_loss;
  wire gate_u_ctrl_o_sync_gained;
  wire [1:0] gate_u_ctrl_state_r;
  wire [1:0] gate_u_ctrl_rot_r;
  wire [2:0] gate_u_ctrl_m_try_r;
  wire [19:0] gate_u_ctrl_anchor_r;
  wire gate_u_ctrl_target_valid_r;
  wire [19:0] gate_u_ctrl_target_r;
  wire [2:0] gate_u_ctrl_bad_r;
  wire [2:0] gate_u_ctrl_frame_m_r;
  wire gate_u_ctrl_len_pending_r;
  wire gate_u_ctrl_resume_r;
  wire [2:0] gate_u_ctrl_len_m_r;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_line_data(i_line_data),
      .i_line_valid(i_line_valid),
      .i_tol(i_tol),
      .i_len_update(i_len_update),
      .i_len_m_sel(i_len_m_sel),
      .o_data(gold_o_data),
      .o_valid(gold_o_valid),
      .o_frame_start(gold_o_frame_start),
      .o_frame_pos(gold_o_frame_pos),
      .o_sync(gold_o_sync),
      .o_m_sel(gold_o_m_sel),
      .o_state(gold_o_state),
      .o_rotation(gold_o_rotation),
      .o_loss(gold_o_loss),
      .o_sync_gained(gold_o_sync_gained),
      .word_r1(gold_word_r1),
      .valid_r1(gold_valid_r1),
      .idx_r1(gold_idx_r1),
      .next_idx_r(gold_next_idx_r),
      .tail_r(gold_tail_r),
      .\u_hunt.o_hit (gold_u_hunt_o_hit),
      .\u_hunt.o_pos (gold_u_hunt_o_pos),
      .\u_hunt.o_rot (gold_u_hunt_o_rot),
      .\u_hunt.o_inside_hit (gold_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos (gold_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot (gold_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2 (gold_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2 (gold_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3 (gold_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3 (gold_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3 (gold_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3 (gold_u_hunt_inside_first_rot_r3),
      .\u_check.o_good (gold_u_check_o_good),
      .\u_check.coarse_sel_r (gold_u_check_coarse_sel_r),
      .\u_check.fine_r (gold_u_check_fine_r),
      .\u_check.invert_r (gold_u_check_invert_r),
      .\u_check.slice_r2 (gold_u_check_slice_r2),
      .\u_check.fine_r2 (gold_u_check_fine_r2),
      .\u_check.invert_r2 (gold_u_check_invert_r2),
      .\u_check.g_quadrature.quadrature_r (gold_u_check_g_quadrature_quadrature_r),
      .\u_check.byte_count_r3 (gold_u_check_byte_count_r3),
      .word_r2(gold_word_r2),
      .word_r3(gold_word_r3),
      .word_r4(gold_word_r4),
      .idx_r2(gold_idx_r2),
      .idx_r3(gold_idx_r3),
      .idx_r4(gold_idx_r4),
      .valid_r2(gold_valid_r2),
      .valid_r3(gold_valid_r3),
      .valid_r4(gold_valid_r4),
      .check_en_r2(gold_check_en_r2),
      .check_en_r3(gold_check_en_r3),
      .check_en_r4(gold_check_en_r4),
      .\u_ctrl.o_target_valid (gold_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx (gold_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos (gold_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot (gold_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid (gold_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start (gold_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos (gold_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss (gold_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained (gold_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r (gold_u_ctrl_state_r),
      .\u_ctrl.rot_r (gold_u_ctrl_rot_r),
      .\u_ctrl.m_try_r (gold_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r (gold_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r (gold_u_ctrl_target_valid_r),
      .\u_ctrl.target_r (gold_u_ctrl_target_r),
      .\u_ctrl.bad_r (gold_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r (gold_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r (gold_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r (gold_u_ctrl_resume_r),
      .\u_ctrl.len_m_r (gold_u_ctrl_len_m_r)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_line_data(i_line_data),
      .i_line_valid(i_line_valid),
      .i_tol(i_tol),
      .i_len_update(i_len_update),
      .i_len_m_sel(i_len_m_sel),
      .\word_r1.i (gold_word_r1),
      .\valid_r1.i (gold_valid_r1),
      .\idx_r1.i (gold_idx_r1),
      .\next_idx_r.i (gold_next_idx_r),
      .\tail_r.i (gold_tail_r),
      .\u_hunt.o_hit.i (gold_u_hunt_o_hit),
      .\u_hunt.o_pos.i (gold_u_hunt_o_pos),
      .\u_hunt.o_rot.i (gold_u_hunt_o_rot),
      .\u_hunt.o_inside_hit.i (gold_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos.i (gold_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot.i (gold_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2.i (gold_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2.i (gold_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3.i (gold_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3.i (gold_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3.i (gold_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3.i (gold_u_hunt_inside_first_rot_r3),
      .\u_check.o_good.i (gold_u_check_o_good),
      .\u_check.coarse_sel_r.i (gold_u_check_coarse_sel_r),
      .\u_check.fine_r.i (gold_u_check_fine_r),
      .\u_check.invert_r.i (gold_u_check_invert_r),
      .\u_check.slice_r2.i (gold_u_check_slice_r2),
      .\u_check.fine_r2.i (gold_u_check_fine_r2),
      .\u_check.invert_r2.i (gold_u_check_invert_r2),
      .\u_check.g_quadrature.quadrature_r.i (gold_u_check_g_quadrature_quadrature_r),
      .\u_check.byte_count_r3.i (gold_u_check_byte_count_r3),
      .\word_r2.i (gold_word_r2),
      .\word_r3.i (gold_word_r3),
      .\word_r4.i (gold_word_r4),
      .\idx_r2.i (gold_idx_r2),
      .\idx_r3.i (gold_idx_r3),
      .\idx_r4.i (gold_idx_r4),
      .\valid_r2.i (gold_valid_r2),
      .\valid_r3.i (gold_valid_r3),
      .\valid_r4.i (gold_valid_r4),
      .\u_ctrl.o_target_valid.i (gold_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx.i (gold_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos.i (gold_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot.i (gold_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid.i (gold_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start.i (gold_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos.i (gold_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss.i (gold_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained.i (gold_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r.i (gold_u_ctrl_state_r),
      .\u_ctrl.rot_r.i (gold_u_ctrl_rot_r),
      .\u_ctrl.m_try_r.i (gold_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r.i (gold_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r.i (gold_u_ctrl_target_valid_r),
      .\u_ctrl.target_r.i (gold_u_ctrl_target_r),
      .\u_ctrl.bad_r.i (gold_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r.i (gold_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r.i (gold_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r.i (gold_u_ctrl_resume_r),
      .\u_ctrl.len_m_r.i (gold_u_ctrl_len_m_r),
      .o_data(gate_o_data),
      .o_valid(gate_o_valid),
      .o_frame_start(gate_o_frame_start),
      .o_frame_pos(gate_o_frame_pos),
      .o_sync(gate_o_sync),
      .o_m_sel(gate_o_m_sel),
      .o_state(gate_o_state),
      .o_rotation(gate_o_rotation),
      .o_loss(gate_o_loss),
      .o_sync_gained(gate_o_sync_gained),
      .word_r1(gate_word_r1),
      .valid_r1(gate_valid_r1),
      .idx_r1(gate_idx_r1),
      .next_idx_r(gate_next_idx_r),
      .tail_r(gate_tail_r),
      .\u_hunt.o_hit (gate_u_hunt_o_hit),
      .\u_hunt.o_pos (gate_u_hunt_o_pos),
      .\u_hunt.o_rot (gate_u_hunt_o_rot),
      .\u_hunt.o_inside_hit (gate_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos (gate_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot (gate_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2 (gate_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2 (gate_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3 (gate_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3 (gate_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3 (gate_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3 (gate_u_hunt_inside_first_rot_r3),
      .\u_check.o_good (gate_u_check_o_good),
      .\u_check.coarse_sel_r (gate_u_check_coarse_sel_r),
      .\u_check.fine_r (gate_u_check_fine_r),
      .\u_check.invert_r (gate_u_check_invert_r),
      .\u_check.slice_r2 (gate_u_check_slice_r2),
      .\u_check.fine_r2 (gate_u_check_fine_r2),
      .\u_check.invert_r2 (gate_u_check_invert_r2),
      .\u_check.g_quadrature.quadrature_r (gate_u_check_g_quadrature_quadrature_r),
      .\u_check.byte_count_r3 (gate_u_check_byte_count_r3),
      .word_r2(gate_word_r2),
      .word_r3(gate_word_r3),
      .word_r4(gate_word_r4),
      .idx_r2(gate_idx_r2),
      .idx_r3(gate_idx_r3),
      .idx_r4(gate_idx_r4),
      .valid_r2(gate_valid_r2),
      .valid_r3(gate_valid_r3),
      .valid_r4(gate_valid_r4),
      .check_en_r2(gate_check_en_r2),
      .check_en_r3(gate_check_en_r3),
      .check_en_r4(gate_check_en_r4),
      .\u_ctrl.o_target_valid (gate_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx (gate_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos (gate_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot (gate_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid (gate_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start (gate_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos (gate_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss (gate_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained (gate_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r (gate_u_ctrl_state_r),
      .\u_ctrl.rot_r (gate_u_ctrl_rot_r),
      .\u_ctrl.m_try_r (gate_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r (gate_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r (gate_u_ctrl_target_valid_r),
      .\u_ctrl.target_r (gate_u_ctrl_target_r),
      .\u_ctrl.bad_r (gate_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r (gate_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r (gate_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r (gate_u_ctrl_resume_r),
      .\u_ctrl.len_m_r (gate_u_ctrl_len_m_r)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    assert (gold_word_r1 == gate_word_r1);
    assert (gold_valid_r1 == gate_valid_r1);
    assert (gold_idx_r1 == gate_idx_r1);
    assert (gold_next_idx_r == gate_next_idx_r);
    assert (gold_tail_r == gate_tail_r);
    assert (gold_u_hunt_o_hit == gate_u_hunt_o_hit);
    assert (gold_u_hunt_o_pos == gate_u_hunt_o_pos);
    assert (gold_u_hunt_o_rot == gate_u_hunt_o_rot);
    assert (gold_u_hunt_o_inside_hit == gate_u_hunt_o_inside_hit);
    assert (gold_u_hunt_o_inside_pos == gate_u_hunt_o_inside_pos);
    assert (gold_u_hunt_o_inside_rot == gate_u_hunt_o_inside_rot);
    assert (gold_u_hunt_hit_r2 == gate_u_hunt_hit_r2);
    assert (gold_u_hunt_hit_rot_r2 == gate_u_hunt_hit_rot_r2);
    assert (gold_u_hunt_group_any_r3 == gate_u_hunt_group_any_r3);
    assert (gold_u_hunt_group_data_r3 == gate_u_hunt_group_data_r3);
    assert (gold_u_hunt_inside_first_r3 == gate_u_hunt_inside_first_r3);
    assert (gold_u_hunt_inside_first_rot_r3 == gate_u_hunt_inside_first_rot_r3);
    assert (gold_u_check_o_good == gate_u_check_o_good);
    assert (gold_u_check_coarse_sel_r == gate_u_check_coarse_sel_r);
    assert (gold_u_check_fine_r == gate_u_check_fine_r);
    assert (gold_u_check_invert_r == gate_u_check_invert_r);
    assert (gold_u_check_slice_r2 == gate_u_check_slice_r2);
    assert (gold_u_check_fine_r2 == gate_u_check_fine_r2);
    assert (gold_u_check_invert_r2 == gate_u_check_invert_r2);
    assert (gold_u_check_g_quadrature_quadrature_r == gate_u_check_g_quadrature_quadrature_r);
    assert (gold_u_check_byte_count_r3 == gate_u_check_byte_count_r3);
    assert (gold_word_r2 == gate_word_r2);
    assert (gold_word_r3 == gate_word_r3);
    assert (gold_word_r4 == gate_word_r4);
    assert (gold_idx_r2 == gate_idx_r2);
    assert (gold_idx_r3 == gate_idx_r3);
    assert (gold_idx_r4 == gate_idx_r4);
    assert (gold_valid_r2 == gate_valid_r2);
    assert (gold_valid_r3 == gate_valid_r3);
    assert (gold_valid_r4 == gate_valid_r4);
    assert (gold_check_en_r2 == gate_check_en_r2 || !gold_valid_r2);
    assert (gold_check_en_r3 == gate_check_en_r3 || !gold_valid_r3);
    assert (gold_check_en_r4 == gate_check_en_r4 || !gold_valid_r4);
    assert (gold_u_ctrl_o_target_valid == gate_u_ctrl_o_target_valid);
    assert (gold_u_ctrl_o_target_idx == gate_u_ctrl_o_target_idx);
    assert (gold_u_ctrl_o_target_pos == gate_u_ctrl_o_target_pos);
    assert (gold_u_ctrl_o_target_rot == gate_u_ctrl_o_target_rot);
    assert (gold_u_ctrl_o_valid == gate_u_ctrl_o_valid);
    assert (gold_u_ctrl_o_frame_start == gate_u_ctrl_o_frame_start);
    assert (gold_u_ctrl_o_frame_pos == gate_u_ctrl_o_frame_pos);
    assert (gold_u_ctrl_o_loss == gate_u_ctrl_o_loss);
    assert (gold_u_ctrl_o_sync_gained == gate_u_ctrl_o_sync_gained);
    assert (gold_u_ctrl_state_r == gate_u_ctrl_state_r);
    assert (gold_u_ctrl_rot_r == gate_u_ctrl_rot_r);
    assert (gold_u_ctrl_m_try_r == gate_u_ctrl_m_try_r);
    assert (gold_u_ctrl_anchor_r == gate_u_ctrl_anchor_r);
    assert (gold_u_ctrl_target_valid_r == gate_u_ctrl_target_valid_r);
    assert (gold_u_ctrl_target_r == gate_u_ctrl_target_r);
    assert (gold_u_ctrl_bad_r == gate_u_ctrl_bad_r);
    assert (gold_u_ctrl_frame_m_r == gate_u_ctrl_frame_m_r);
    assert (gold_u_ctrl_len_pending_r == gate_u_ctrl_len_pending_r);
    assert (gold_u_ctrl_resume_r == gate_u_ctrl_resume_r);
    assert (gold_u_ctrl_len_m_r == gate_u_ctrl_len_m_r);
    if (started) begin
      assert (gold_o_data == gate_o_data);
      assert (gold_o_valid == gate_o_valid);
      assert (gold_o_frame_start == gate_o_frame_start);
      assert (gold_o_frame_pos == gate_o_frame_pos);
      assert (gold_o_sync == gate_o_sync);
      assert (gold_o_m_sel == gate_o_m_sel);
      assert (gold_o_state == gate_o_state);
      assert (gold_o_rotation == gate_o_rotation);
      assert (gold_o_loss == gate_o_loss);
      assert (gold_o_sync_gained == gate_o_sync_gained);
    end
  end

endmodule

[file miter_sd.sv]
module msn_seq_miter (
    input wire i_clk,
    input wire i_rst_n,
    input wire i_srst,
    input wire [1919:0] i_line_data,
    input wire i_line_valid,
    input wire [3:0] i_tol,
    input wire i_len_update,
    input wire [2:0] i_len_m_sel
);

  wire [1919:0] gold_o_data;
  wire gold_o_valid;
  wire gold_o_frame_start;
  wire [10:0] gold_o_frame_pos;
  wire gold_o_sync;
  wire [2:0] gold_o_m_sel;
  wire [1:0] gold_o_state;
  wire [1:0] gold_o_rotation;
  wire gold_o_loss;
  wire gold_o_sync_gained;
  wire [1919:0] gold_word_r1;
  wire gold_valid_r1;
  wire [8:0] gold_idx_r1;
  wire [8:0] gold_next_idx_r;
  wire [62:0] gold_tail_r;
  wire gold_u_hunt_o_hit;
  wire [10:0] gold_u_hunt_o_pos;
  wire [1:0] gold_u_hunt_o_rot;
  wire gold_u_hunt_o_inside_hit;
  wire [10:0] gold_u_hunt_o_inside_pos;
  wire [1:0] gold_u_hunt_o_inside_rot;
  wire [639:0] gold_u_hunt_hit_r2;
  wire [1279:0] gold_u_hunt_hit_rot_r2;
  wire [9:0] gold_u_hunt_group_any_r3;
  wire [79:0] gold_u_hunt_group_data_r3;
  wire gold_u_hunt_inside_first_r3;
  wire [1:0] gold_u_hunt_inside_first_rot_r3;
  wire gold_u_check_o_good;
  wire [9:0] gold_u_check_coarse_sel_r;
  wire [5:0] gold_u_check_fine_r;
  wire gold_u_check_invert_r;
  wire [126:0] gold_u_check_slice_r2;
  wire [5:0] gold_u_check_fine_r2;
  wire gold_u_check_invert_r2;
  wire [31:0] gold_u_check_byte_count_r3;
  wire [1919:0] gold_word_r2;
  wire [1919:0] gold_word_r3;
  wire [1919:0] gold_word_r4;
  wire [8:0] gold_idx_r2;
  wire [8:0] gold_idx_r3;
  wire [8:0] gold_idx_r4;
  wire gold_valid_r2;
  wire gold_valid_r3;
  wire gold_valid_r4;
  wire gold_check_en_r2;
  wire gold_check_en_r3;
  wire gold_check_en_r4;
  wire gold_u_ctrl_o_target_valid;
  wire [8:0] gold_u_ctrl_o_target_idx;
  wire [10:0] gold_u_ctrl_o_target_pos;
  wire [1:0] gold_u_ctrl_o_target_rot;
  wire gold_u_ctrl_o_valid;
  wire gold_u_ctrl_o_frame_start;
  wire [10:0] gold_u_ctrl_o_frame_pos;
  wire gold_u_ctrl_o_loss;
  wire gold_u_ctrl_o_sync_gained;
  wire [1:0] gold_u_ctrl_state_r;
  wire [1:0] gold_u_ctrl_rot_r;
  wire [2:0] gold_u_ctrl_m_try_r;
  wire [19:0] gold_u_ctrl_anchor_r;
  wire gold_u_ctrl_target_valid_r;
  wire [19:0] gold_u_ctrl_target_r;
  wire [2:0] gold_u_ctrl_bad_r;
  wire [2:0] gold_u_ctrl_frame_m_r;
  wire gold_u_ctrl_len_pending_r;
  wire gold_u_ctrl_resume_r;
  wire [2:0] gold_u_ctrl_len_m_r;
  wire [1919:0] gate_o_data;
  wire gate_o_valid;
  wire gate_o_frame_start;
  wire [10:0] gate_o_frame_pos;
  wire gate_o_sync;
  wire [2:0] gate_o_m_sel;
  wire [1:0] gate_o_state;
  wire [1:0] gate_o_rotation;
  wire gate_o_loss;
  wire gate_o_sync_gained;
  wire [1919:0] gate_word_r1;
  wire gate_valid_r1;
  wire [8:0] gate_idx_r1;
  wire [8:0] gate_next_idx_r;
  wire [62:0] gate_tail_r;
  wire gate_u_hunt_o_hit;
  wire [10:0] gate_u_hunt_o_pos;
  wire [1:0] gate_u_hunt_o_rot;
  wire gate_u_hunt_o_inside_hit;
  wire [10:0] gate_u_hunt_o_inside_pos;
  wire [1:0] gate_u_hunt_o_inside_rot;
  wire [639:0] gate_u_hunt_hit_r2;
  wire [1279:0] gate_u_hunt_hit_rot_r2;
  wire [9:0] gate_u_hunt_group_any_r3;
  wire [79:0] gate_u_hunt_group_data_r3;
  wire gate_u_hunt_inside_first_r3;
  wire [1:0] gate_u_hunt_inside_first_rot_r3;
  wire gate_u_check_o_good;
  wire [9:0] gate_u_check_coarse_sel_r;
  wire [5:0] gate_u_check_fine_r;
  wire gate_u_check_invert_r;
  wire [126:0] gate_u_check_slice_r2;
  wire [5:0] gate_u_check_fine_r2;
  wire gate_u_check_invert_r2;
  wire [31:0] gate_u_check_byte_count_r3;
  wire [1919:0] gate_word_r2;
  wire [1919:0] gate_word_r3;
  wire [1919:0] gate_word_r4;
  wire [8:0] gate_idx_r2;
  wire [8:0] gate_idx_r3;
  wire [8:0] gate_idx_r4;
  wire gate_valid_r2;
  wire gate_valid_r3;
  wire gate_valid_r4;
  wire gate_check_en_r2;
  wire gate_check_en_r3;
  wire gate_check_en_r4;
  wire gate_u_ctrl_o_target_valid;
  wire [8:0] gate_u_ctrl_o_target_idx;
  wire [10:0] gate_u_ctrl_o_target_pos;
  wire [1:0] gate_u_ctrl_o_target_rot;
  wire gate_u_ctrl_o_valid;
  wire gate_u_ctrl_o_frame_start;
  wire [10:0] gate_u_ctrl_o_frame_pos;
  wire gate_u_ctrl_o_loss;
  wire gate_u_ctrl_o_sync_gained;
  wire [1:0] gate_u_ctrl_state_r;
  wire [1:0] gate_u_ctrl_rot_r;
  wire [2:0] gate_u_ctrl_m_try_r;
  wire [19:0] gate_u_ctrl_anchor_r;
  wire gate_u_ctrl_target_valid_r;
  wire [19:0] gate_u_ctrl_target_r;
  wire [2:0] gate_u_ctrl_bad_r;
  wire [2:0] gate_u_ctrl_frame_m_r;
  wire gate_u_ctrl_len_pending_r;
  wire gate_u_ctrl_resume_r;
  wire [2:0] gate_u_ctrl_len_m_r;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_line_data(i_line_data),
      .i_line_valid(i_line_valid),
      .i_tol(i_tol),
      .i_len_update(i_len_update),
      .i_len_m_sel(i_len_m_sel),
      .o_data(gold_o_data),
      .o_valid(gold_o_valid),
      .o_frame_start(gold_o_frame_start),
      .o_frame_pos(gold_o_frame_pos),
      .o_sync(gold_o_sync),
      .o_m_sel(gold_o_m_sel),
      .o_state(gold_o_state),
      .o_rotation(gold_o_rotation),
      .o_loss(gold_o_loss),
      .o_sync_gained(gold_o_sync_gained),
      .word_r1(gold_word_r1),
      .valid_r1(gold_valid_r1),
      .idx_r1(gold_idx_r1),
      .next_idx_r(gold_next_idx_r),
      .tail_r(gold_tail_r),
      .\u_hunt.o_hit (gold_u_hunt_o_hit),
      .\u_hunt.o_pos (gold_u_hunt_o_pos),
      .\u_hunt.o_rot (gold_u_hunt_o_rot),
      .\u_hunt.o_inside_hit (gold_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos (gold_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot (gold_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2 (gold_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2 (gold_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3 (gold_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3 (gold_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3 (gold_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3 (gold_u_hunt_inside_first_rot_r3),
      .\u_check.o_good (gold_u_check_o_good),
      .\u_check.coarse_sel_r (gold_u_check_coarse_sel_r),
      .\u_check.fine_r (gold_u_check_fine_r),
      .\u_check.invert_r (gold_u_check_invert_r),
      .\u_check.slice_r2 (gold_u_check_slice_r2),
      .\u_check.fine_r2 (gold_u_check_fine_r2),
      .\u_check.invert_r2 (gold_u_check_invert_r2),
      .\u_check.byte_count_r3 (gold_u_check_byte_count_r3),
      .word_r2(gold_word_r2),
      .word_r3(gold_word_r3),
      .word_r4(gold_word_r4),
      .idx_r2(gold_idx_r2),
      .idx_r3(gold_idx_r3),
      .idx_r4(gold_idx_r4),
      .valid_r2(gold_valid_r2),
      .valid_r3(gold_valid_r3),
      .valid_r4(gold_valid_r4),
      .check_en_r2(gold_check_en_r2),
      .check_en_r3(gold_check_en_r3),
      .check_en_r4(gold_check_en_r4),
      .\u_ctrl.o_target_valid (gold_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx (gold_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos (gold_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot (gold_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid (gold_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start (gold_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos (gold_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss (gold_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained (gold_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r (gold_u_ctrl_state_r),
      .\u_ctrl.rot_r (gold_u_ctrl_rot_r),
      .\u_ctrl.m_try_r (gold_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r (gold_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r (gold_u_ctrl_target_valid_r),
      .\u_ctrl.target_r (gold_u_ctrl_target_r),
      .\u_ctrl.bad_r (gold_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r (gold_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r (gold_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r (gold_u_ctrl_resume_r),
      .\u_ctrl.len_m_r (gold_u_ctrl_len_m_r)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_line_data(i_line_data),
      .i_line_valid(i_line_valid),
      .i_tol(i_tol),
      .i_len_update(i_len_update),
      .i_len_m_sel(i_len_m_sel),
      .\word_r1.i (gold_word_r1),
      .\valid_r1.i (gold_valid_r1),
      .\idx_r1.i (gold_idx_r1),
      .\next_idx_r.i (gold_next_idx_r),
      .\tail_r.i (gold_tail_r),
      .\u_hunt.o_hit.i (gold_u_hunt_o_hit),
      .\u_hunt.o_pos.i (gold_u_hunt_o_pos),
      .\u_hunt.o_rot.i (gold_u_hunt_o_rot),
      .\u_hunt.o_inside_hit.i (gold_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos.i (gold_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot.i (gold_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2.i (gold_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2.i (gold_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3.i (gold_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3.i (gold_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3.i (gold_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3.i (gold_u_hunt_inside_first_rot_r3),
      .\u_check.o_good.i (gold_u_check_o_good),
      .\u_check.coarse_sel_r.i (gold_u_check_coarse_sel_r),
      .\u_check.fine_r.i (gold_u_check_fine_r),
      .\u_check.invert_r.i (gold_u_check_invert_r),
      .\u_check.slice_r2.i (gold_u_check_slice_r2),
      .\u_check.fine_r2.i (gold_u_check_fine_r2),
      .\u_check.invert_r2.i (gold_u_check_invert_r2),
      .\u_check.byte_count_r3.i (gold_u_check_byte_count_r3),
      .\word_r2.i (gold_word_r2),
      .\word_r3.i (gold_word_r3),
      .\word_r4.i (gold_word_r4),
      .\idx_r2.i (gold_idx_r2),
      .\idx_r3.i (gold_idx_r3),
      .\idx_r4.i (gold_idx_r4),
      .\valid_r2.i (gold_valid_r2),
      .\valid_r3.i (gold_valid_r3),
      .\valid_r4.i (gold_valid_r4),
      .\u_ctrl.o_target_valid.i (gold_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx.i (gold_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos.i (gold_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot.i (gold_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid.i (gold_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start.i (gold_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos.i (gold_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss.i (gold_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained.i (gold_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r.i (gold_u_ctrl_state_r),
      .\u_ctrl.rot_r.i (gold_u_ctrl_rot_r),
      .\u_ctrl.m_try_r.i (gold_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r.i (gold_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r.i (gold_u_ctrl_target_valid_r),
      .\u_ctrl.target_r.i (gold_u_ctrl_target_r),
      .\u_ctrl.bad_r.i (gold_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r.i (gold_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r.i (gold_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r.i (gold_u_ctrl_resume_r),
      .\u_ctrl.len_m_r.i (gold_u_ctrl_len_m_r),
      .o_data(gate_o_data),
      .o_valid(gate_o_valid),
      .o_frame_start(gate_o_frame_start),
      .o_frame_pos(gate_o_frame_pos),
      .o_sync(gate_o_sync),
      .o_m_sel(gate_o_m_sel),
      .o_state(gate_o_state),
      .o_rotation(gate_o_rotation),
      .o_loss(gate_o_loss),
      .o_sync_gained(gate_o_sync_gained),
      .word_r1(gate_word_r1),
      .valid_r1(gate_valid_r1),
      .idx_r1(gate_idx_r1),
      .next_idx_r(gate_next_idx_r),
      .tail_r(gate_tail_r),
      .\u_hunt.o_hit (gate_u_hunt_o_hit),
      .\u_hunt.o_pos (gate_u_hunt_o_pos),
      .\u_hunt.o_rot (gate_u_hunt_o_rot),
      .\u_hunt.o_inside_hit (gate_u_hunt_o_inside_hit),
      .\u_hunt.o_inside_pos (gate_u_hunt_o_inside_pos),
      .\u_hunt.o_inside_rot (gate_u_hunt_o_inside_rot),
      .\u_hunt.hit_r2 (gate_u_hunt_hit_r2),
      .\u_hunt.hit_rot_r2 (gate_u_hunt_hit_rot_r2),
      .\u_hunt.group_any_r3 (gate_u_hunt_group_any_r3),
      .\u_hunt.group_data_r3 (gate_u_hunt_group_data_r3),
      .\u_hunt.inside_first_r3 (gate_u_hunt_inside_first_r3),
      .\u_hunt.inside_first_rot_r3 (gate_u_hunt_inside_first_rot_r3),
      .\u_check.o_good (gate_u_check_o_good),
      .\u_check.coarse_sel_r (gate_u_check_coarse_sel_r),
      .\u_check.fine_r (gate_u_check_fine_r),
      .\u_check.invert_r (gate_u_check_invert_r),
      .\u_check.slice_r2 (gate_u_check_slice_r2),
      .\u_check.fine_r2 (gate_u_check_fine_r2),
      .\u_check.invert_r2 (gate_u_check_invert_r2),
      .\u_check.byte_count_r3 (gate_u_check_byte_count_r3),
      .word_r2(gate_word_r2),
      .word_r3(gate_word_r3),
      .word_r4(gate_word_r4),
      .idx_r2(gate_idx_r2),
      .idx_r3(gate_idx_r3),
      .idx_r4(gate_idx_r4),
      .valid_r2(gate_valid_r2),
      .valid_r3(gate_valid_r3),
      .valid_r4(gate_valid_r4),
      .check_en_r2(gate_check_en_r2),
      .check_en_r3(gate_check_en_r3),
      .check_en_r4(gate_check_en_r4),
      .\u_ctrl.o_target_valid (gate_u_ctrl_o_target_valid),
      .\u_ctrl.o_target_idx (gate_u_ctrl_o_target_idx),
      .\u_ctrl.o_target_pos (gate_u_ctrl_o_target_pos),
      .\u_ctrl.o_target_rot (gate_u_ctrl_o_target_rot),
      .\u_ctrl.o_valid (gate_u_ctrl_o_valid),
      .\u_ctrl.o_frame_start (gate_u_ctrl_o_frame_start),
      .\u_ctrl.o_frame_pos (gate_u_ctrl_o_frame_pos),
      .\u_ctrl.o_loss (gate_u_ctrl_o_loss),
      .\u_ctrl.o_sync_gained (gate_u_ctrl_o_sync_gained),
      .\u_ctrl.state_r (gate_u_ctrl_state_r),
      .\u_ctrl.rot_r (gate_u_ctrl_rot_r),
      .\u_ctrl.m_try_r (gate_u_ctrl_m_try_r),
      .\u_ctrl.anchor_r (gate_u_ctrl_anchor_r),
      .\u_ctrl.target_valid_r (gate_u_ctrl_target_valid_r),
      .\u_ctrl.target_r (gate_u_ctrl_target_r),
      .\u_ctrl.bad_r (gate_u_ctrl_bad_r),
      .\u_ctrl.frame_m_r (gate_u_ctrl_frame_m_r),
      .\u_ctrl.len_pending_r (gate_u_ctrl_len_pending_r),
      .\u_ctrl.resume_r (gate_u_ctrl_resume_r),
      .\u_ctrl.len_m_r (gate_u_ctrl_len_m_r)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    assert (gold_word_r1 == gate_word_r1);
    assert (gold_valid_r1 == gate_valid_r1);
    assert (gold_idx_r1 == gate_idx_r1);
    assert (gold_next_idx_r == gate_next_idx_r);
    assert (gold_tail_r == gate_tail_r);
    assert (gold_u_hunt_o_hit == gate_u_hunt_o_hit);
    assert (gold_u_hunt_o_pos == gate_u_hunt_o_pos);
    assert (gold_u_hunt_o_rot == gate_u_hunt_o_rot);
    assert (gold_u_hunt_o_inside_hit == gate_u_hunt_o_inside_hit);
    assert (gold_u_hunt_o_inside_pos == gate_u_hunt_o_inside_pos);
    assert (gold_u_hunt_o_inside_rot == gate_u_hunt_o_inside_rot);
    assert (gold_u_hunt_hit_r2 == gate_u_hunt_hit_r2);
    assert (gold_u_hunt_hit_rot_r2 == gate_u_hunt_hit_rot_r2);
    assert (gold_u_hunt_group_any_r3 == gate_u_hunt_group_any_r3);
    assert (gold_u_hunt_group_data_r3 == gate_u_hunt_group_data_r3);
    assert (gold_u_hunt_inside_first_r3 == gate_u_hunt_inside_first_r3);
    assert (gold_u_hunt_inside_first_rot_r3 == gate_u_hunt_inside_first_rot_r3);
    assert (gold_u_check_o_good == gate_u_check_o_good);
    assert (gold_u_check_coarse_sel_r == gate_u_check_coarse_sel_r);
    assert (gold_u_check_fine_r == gate_u_check_fine_r);
    assert (gold_u_check_invert_r == gate_u_check_invert_r);
    assert (gold_u_check_slice_r2 == gate_u_check_slice_r2);
    assert (gold_u_check_fine_r2 == gate_u_check_fine_r2);
    assert (gold_u_check_invert_r2 == gate_u_check_invert_r2);
    assert (gold_u_check_byte_count_r3 == gate_u_check_byte_count_r3);
    assert (gold_word_r2 == gate_word_r2);
    assert (gold_word_r3 == gate_word_r3);
    assert (gold_word_r4 == gate_word_r4);
    assert (gold_idx_r2 == gate_idx_r2);
    assert (gold_idx_r3 == gate_idx_r3);
    assert (gold_idx_r4 == gate_idx_r4);
    assert (gold_valid_r2 == gate_valid_r2);
    assert (gold_valid_r3 == gate_valid_r3);
    assert (gold_valid_r4 == gate_valid_r4);
    assert (gold_check_en_r2 == gate_check_en_r2 || !gold_valid_r2);
    assert (gold_check_en_r3 == gate_check_en_r3 || !gold_valid_r3);
    assert (gold_check_en_r4 == gate_check_en_r4 || !gold_valid_r4);
    assert (gold_u_ctrl_o_target_valid == gate_u_ctrl_o_target_valid);
    assert (gold_u_ctrl_o_target_idx == gate_u_ctrl_o_target_idx);
    assert (gold_u_ctrl_o_target_pos == gate_u_ctrl_o_target_pos);
    assert (gold_u_ctrl_o_target_rot == gate_u_ctrl_o_target_rot);
    assert (gold_u_ctrl_o_valid == gate_u_ctrl_o_valid);
    assert (gold_u_ctrl_o_frame_start == gate_u_ctrl_o_frame_start);
    assert (gold_u_ctrl_o_frame_pos == gate_u_ctrl_o_frame_pos);
    assert (gold_u_ctrl_o_loss == gate_u_ctrl_o_loss);
    assert (gold_u_ctrl_o_sync_gained == gate_u_ctrl_o_sync_gained);
    assert (gold_u_ctrl_state_r == gate_u_ctrl_state_r);
    assert (gold_u_ctrl_rot_r == gate_u_ctrl_rot_r);
    assert (gold_u_ctrl_m_try_r == gate_u_ctrl_m_try_r);
    assert (gold_u_ctrl_anchor_r == gate_u_ctrl_anchor_r);
    assert (gold_u_ctrl_target_valid_r == gate_u_ctrl_target_valid_r);
    assert (gold_u_ctrl_target_r == gate_u_ctrl_target_r);
    assert (gold_u_ctrl_bad_r == gate_u_ctrl_bad_r);
    assert (gold_u_ctrl_frame_m_r == gate_u_ctrl_frame_m_r);
    assert (gold_u_ctrl_len_pending_r == gate_u_ctrl_len_pending_r);
    assert (gold_u_ctrl_resume_r == gate_u_ctrl_resume_r);
    assert (gold_u_ctrl_len_m_r == gate_u_ctrl_len_m_r);
    if (started) begin
      assert (gold_o_data == gate_o_data);
      assert (gold_o_valid == gate_o_valid);
      assert (gold_o_frame_start == gate_o_frame_start);
      assert (gold_o_frame_pos == gate_o_frame_pos);
      assert (gold_o_sync == gate_o_sync);
      assert (gold_o_m_sel == gate_o_m_sel);
      assert (gold_o_state == gate_o_state);
      assert (gold_o_rotation == gate_o_rotation);
      assert (gold_o_loss == gate_o_loss);
      assert (gold_o_sync_gained == gate_o_sync_gained);
    end
  end

endmodule
