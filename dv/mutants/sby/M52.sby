[options]
mode prove
timeout 3600

[engines]
abc &get -n; &scorr; &put; scorr; pdr

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_dec_schedule.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_sd_dec_schedule
hierarchy -top msn_sd_dec_schedule
proc
rename msn_sd_dec_schedule gold
design -save gold
design -reset
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_dec_schedule.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_sd_dec_schedule
hierarchy -top msn_sd_dec_schedule
proc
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
      .o_lof_frame(gold_o_lof_frame)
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
      .o_fill_valid(gate_o_fill_valid),
      .o_fill_buffer(gate_o_fill_buffer),
      .o_fill_beat(gate_o_fill_beat),
      .o_issue_next(gate_o_issue_next),
      .o_issue(gate_o_issue),
      .o_claim_valid(gate_o_claim_valid),
      .o_claim_info(gate_o_claim_info),
      .o_claim_age(gate_o_claim_age),
      .o_overrun(gate_o_overrun),
      .o_lof_frame(gate_o_lof_frame)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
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
