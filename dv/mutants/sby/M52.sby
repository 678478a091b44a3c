[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_dec_schedule.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_sd_dec_schedule
hierarchy -top msn_sd_dec_schedule
proc
flatten
opt_clean
expose -dff
rename msn_sd_dec_schedule gold
design -save gold
design -reset
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_dec_schedule.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_sd_dec_schedule
hierarchy -top msn_sd_dec_schedule
proc
flatten
opt_clean
expose -dff -cut w:* x:* %d w:old_valid_r %d
expose -dff
rename msn_sd_dec_schedule gate
design -save gate
design -reset
design -copy-from gold gold
design -copy-from gate gate
read_verilog -sv -formal miter.sv
hierarchy -top msn_seq_miter
proc
flatten
opt_clean
opt_mem
memory_map
setundef -init -zero
opt -full
prep -top msn_seq_miter

[file miter.sv]
module msn_seq_miter (
    input wire i_clk,
    input wire i_rst_n,
    input wire i_srst,
    input wire i_frame_start,
    input wire i_sync,
    input wire i_loss,
    input wire i_beat_valid,
    input wire [27:0] i_beat,
    input wire i_beat_hdr_err,
    input wire [15:0] i_beat_stamp
);

  wire gold_o_fill_valid;
  wire [1:0] gold_o_fill_buffer;
  wire [4:0] gold_o_fill_beat;
  wire [10:0] gold_o_issue_next;
  wire [10:0] gold_o_issue;
  wire gold_o_claim_valid;
  wire [45:0] gold_o_claim_info;
  wire [10:0] gold_o_claim_age;
  wire gold_o_overrun;
  wire gold_o_lof_frame;
  wire gold_seen_frame_r;
  wire [10:0] gold_since_frame_r;
  wire [10:0] gold_gap_r;
  wire gold_overrun_pending_r;
  wire gold_fill_active_r;
  wire [1:0] gold_fill_buffer_r;
  wire gold_complete_valid_r;
  wire [1:0] gold_complete_buffer_r;
  wire gold_new_valid_r;
  wire [1:0] gold_new_buffer_r;
  wire gold_new_pass_r;
  wire gold_old_valid_r;
  wire [1:0] gold_old_buffer_r;
  wire gold_old_overrun_r;
  wire [10:0] gold_phase_r;
  wire [137:0] gold_info_r;
  wire [32:0] gold_age_r;
  wire gold_sync_r;
  wire gold_lost_r;
  wire gold_run_r;
  wire gold_tick_pending_r;
  wire [10:0] gold_period_r;
  wire gate_o_fill_valid;
  wire [1:0] gate_o_fill_buffer;
  wire [4:0] gate_o_fill_beat;
  wire [10:0] gate_o_issue_next;
  wire [10:0] gate_o_issue;
  wire gate_o_claim_valid;
  wire [45:0] gate_o_claim_info;
  wire [10:0] gate_o_claim_age;
  wire gate_o_overrun;
  wire gate_o_lof_frame;
  wire gate_seen_frame_r;
  wire [10:0] gate_since_frame_r;
  wire [10:0] gate_gap_r;
  wire gate_overrun_pending_r;
  wire gate_fill_active_r;
  wire [1:0] gate_fill_buffer_r;
  wire gate_complete_valid_r;
  wire [1:0] gate_complete_buffer_r;
  wire gate_new_valid_r;
  wire [1:0] gate_new_buffer_r;
  wire gate_new_pass_r;
  wire gate_old_valid_r;
  wire [1:0] gate_old_buffer_r;
  wire gate_old_overrun_r;
  wire [10:0] gate_phase_r;
  wire [137:0] gate_info_r;
  wire [32:0] gate_age_r;
  wire gate_sync_r;
  wire gate_lost_r;
  wire gate_run_r;
  wire gate_tick_pending_r;
  wire [10:0] gate_period_r;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_frame_start(i_frame_start),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_beat_valid(i_beat_valid),
      .i_beat(i_beat),
      .i_beat_hdr_err(i_beat_hdr_err),
      .i_beat_stamp(i_beat_stamp),
      .o_fill_valid(gold_o_fill_valid),
      .o_fill_buffer(gold_o_fill_buffer),
      .o_fill_beat(gold_o_fill_beat),
      .o_issue_next(gold_o_issue_next),
      .o_issue(gold_o_issue),
      .o_claim_valid(gold_o_claim_valid),
      .o_claim_info(gold_o_claim_info),
      .o_claim_age(gold_o_claim_age),
      .o_overrun(gold_o_overrun),
      .o_lof_frame(gold_o_lof_frame),
      .seen_frame_r(gold_seen_frame_r),
      .since_frame_r(gold_since_frame_r),
      .gap_r(gold_gap_r),
      .overrun_pending_r(gold_overrun_pending_r),
      .fill_active_r(gold_fill_active_r),
      .fill_buffer_r(gold_fill_buffer_r),
      .complete_valid_r(gold_complete_valid_r),
      .complete_buffer_r(gold_complete_buffer_r),
      .new_valid_r(gold_new_valid_r),
      .new_buffer_r(gold_new_buffer_r),
      .new_pass_r(gold_new_pass_r),
      .old_valid_r(gold_old_valid_r),
      .old_buffer_r(gold_old_buffer_r),
      .old_overrun_r(gold_old_overrun_r),
      .phase_r(gold_phase_r),
      .info_r(gold_info_r),
      .age_r(gold_age_r),
      .sync_r(gold_sync_r),
      .lost_r(gold_lost_r),
      .run_r(gold_run_r),
      .tick_pending_r(gold_tick_pending_r),
      .period_r(gold_period_r)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_frame_start(i_frame_start),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_beat_valid(i_beat_valid),
      .i_beat(i_beat),
      .i_beat_hdr_err(i_beat_hdr_err),
      .i_beat_stamp(i_beat_stamp),
      .\seen_frame_r.i (gold_seen_frame_r),
      .\since_frame_r.i (gold_since_frame_r),
      .\gap_r.i (gold_gap_r),
      .\overrun_pending_r.i (gold_overrun_pending_r),
      .\fill_active_r.i (gold_fill_active_r),
      .\fill_buffer_r.i (gold_fill_buffer_r),
      .\complete_valid_r.i (gold_complete_valid_r),
      .\complete_buffer_r.i (gold_complete_buffer_r),
      .\new_valid_r.i (gold_new_valid_r),
      .\new_buffer_r.i (gold_new_buffer_r),
      .\new_pass_r.i (gold_new_pass_r),
      .\old_buffer_r.i (gold_old_buffer_r),
      .\old_overrun_r.i (gold_old_overrun_r),
      .\phase_r.i (gold_phase_r),
      .\info_r.i (gold_info_r),
      .\age_r.i (gold_age_r),
      .\sync_r.i (gold_sync_r),
      .\lost_r.i (gold_lost_r),
      .\run_r.i (gold_run_r),
      .\tick_pending_r.i (gold_tick_pending_r),
      .\period_r.i (gold_period_r),
      .o_fill_valid(gate_o_fill_valid),
      .o_fill_buffer(gate_o_fill_buffer),
      .o_fill_beat(gate_o_fill_beat),
      .o_issue_next(gate_o_issue_next),
      .o_issue(gate_o_issue),
      .o_claim_valid(gate_o_claim_valid),
      .o_claim_info(gate_o_claim_info),
      .o_claim_age(gate_o_claim_age),
      .o_overrun(gate_o_overrun),
      .o_lof_frame(gate_o_lof_frame),
      .seen_frame_r(gate_seen_frame_r),
      .since_frame_r(gate_since_frame_r),
      .gap_r(gate_gap_r),
      .overrun_pending_r(gate_overrun_pending_r),
      .fill_active_r(gate_fill_active_r),
      .fill_buffer_r(gate_fill_buffer_r),
      .complete_valid_r(gate_complete_valid_r),
      .complete_buffer_r(gate_complete_buffer_r),
      .new_valid_r(gate_new_valid_r),
      .new_buffer_r(gate_new_buffer_r),
      .new_pass_r(gate_new_pass_r),
      .old_valid_r(gate_old_valid_r),
      .old_buffer_r(gate_old_buffer_r),
      .old_overrun_r(gate_old_overrun_r),
      .phase_r(gate_phase_r),
      .info_r(gate_info_r),
      .age_r(gate_age_r),
      .sync_r(gate_sync_r),
      .lost_r(gate_lost_r),
      .run_r(gate_run_r),
      .tick_pending_r(gate_tick_pending_r),
      .period_r(gate_period_r)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    assert (gold_seen_frame_r == gate_seen_frame_r);
    assert (gold_since_frame_r == gate_since_frame_r);
    assert (gold_gap_r == gate_gap_r);
    assert (gold_overrun_pending_r == gate_overrun_pending_r);
    assert (gold_fill_active_r == gate_fill_active_r);
    assert (gold_fill_buffer_r == gate_fill_buffer_r);
    assert (gold_complete_valid_r == gate_complete_valid_r);
    assert (gold_complete_buffer_r == gate_complete_buffer_r);
    assert (gold_new_valid_r == gate_new_valid_r);
    assert (gold_new_buffer_r == gate_new_buffer_r);
    assert (gold_new_pass_r == gate_new_pass_r);
    assert (gold_old_valid_r == gate_old_valid_r || gold_phase_r == '1);
    assert (gold_old_buffer_r == gate_old_buffer_r);
    assert (gold_old_overrun_r == gate_old_overrun_r);
    assert (gold_phase_r == gate_phase_r);
    assert (gold_info_r == gate_info_r);
    assert (gold_age_r == gate_age_r);
    assert (gold_sync_r == gate_sync_r);
    assert (gold_lost_r == gate_lost_r);
    assert (gold_run_r == gate_run_r);
    assert (gold_tick_pending_r == gate_tick_pending_r);
    assert (gold_period_r == gate_period_r);
    if (started) begin
      assert (gold_o_fill_valid == gate_o_fill_valid);
      assert (gold_o_fill_buffer == gate_o_fill_buffer);
      assert (gold_o_fill_beat == gate_o_fill_beat);
      assert (gold_o_issue_next == gate_o_issue_next);
      assert (gold_o_issue == gate_o_issue);
      assert (gold_o_claim_valid == gate_o_claim_valid);
      assert (gold_o_claim_info == gate_o_claim_info);
      assert (gold_o_claim_age == gate_o_claim_age);
      assert (gold_o_overrun == gate_o_overrun);
      assert (gold_o_lof_frame == gate_o_lof_frame);
    end
  end

endmodule
