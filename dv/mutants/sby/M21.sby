[tasks]
hd
sd

[options]
mode prove
timeout 3600

[engines]
abc &get -n; &scorr; &put; scorr; pdr

[script]
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_deframe_tracker.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_deframe_tracker
hd: hierarchy -top msn_rx_deframe_tracker
hd: proc
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_deframe_tracker.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_deframe_tracker
sd: hierarchy -top msn_rx_deframe_tracker
sd: proc
rename msn_rx_deframe_tracker gold
design -save gold
design -reset
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_deframe_tracker.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_deframe_tracker
hd: hierarchy -top msn_rx_deframe_tracker
hd: proc
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_deframe_tracker.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_deframe_tracker
sd: hierarchy -top msn_rx_deframe_tracker
sd: proc
rename msn_rx_deframe_tracker gate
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
    input wire i_sync,
    input wire i_loss,
    input wire i_frame_begin,
    input wire i_frame_restart,
    input wire [2:0] i_frame_m_sel,
    input wire i_frame_tag,
    input wire i_hdr_valid,
    input wire i_hdr_ok,
    input wire [44:0] i_hdr_fields,
    input wire i_hdr_tag
);

  wire gold_o_info_valid;
  wire gold_o_info_emit;
  wire [5:0] gold_o_info_mode;
  wire [7:0] gold_o_info_mfi;
  wire gold_o_info_chain_start;
  wire gold_o_info_linked;
  wire gold_o_info_hdr_err;
  wire gold_o_info_tag;
  wire gold_o_len_update;
  wire [2:0] gold_o_len_m_sel;
  wire gold_o_hdr_err;
  wire gold_o_lom;
  wire gold_o_mode_change;
  wire [5:0] gold_o_rx_mode;
  wire gold_o_rx_mode_valid;
  wire gate_o_info_valid;
  wire gate_o_info_emit;
  wire [5:0] gate_o_info_mode;
  wire [7:0] gate_o_info_mfi;
  wire gate_o_info_chain_start;
  wire gate_o_info_linked;
  wire gate_o_info_hdr_err;
  wire gate_o_info_tag;
  wire gate_o_len_update;
  wire [2:0] gate_o_len_m_sel;
  wire gate_o_hdr_err;
  wire gate_o_lom;
  wire gate_o_mode_change;
  wire [5:0] gate_o_rx_mode;
  wire gate_o_rx_mode_valid;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_frame_begin(i_frame_begin),
      .i_frame_restart(i_frame_restart),
      .i_frame_m_sel(i_frame_m_sel),
      .i_frame_tag(i_frame_tag),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_ok(i_hdr_ok),
      .i_hdr_fields(i_hdr_fields),
      .i_hdr_tag(i_hdr_tag),
      .o_info_valid(gold_o_info_valid),
      .o_info_emit(gold_o_info_emit),
      .o_info_mode(gold_o_info_mode),
      .o_info_mfi(gold_o_info_mfi),
      .o_info_chain_start(gold_o_info_chain_start),
      .o_info_linked(gold_o_info_linked),
      .o_info_hdr_err(gold_o_info_hdr_err),
      .o_info_tag(gold_o_info_tag),
      .o_len_update(gold_o_len_update),
      .o_len_m_sel(gold_o_len_m_sel),
      .o_hdr_err(gold_o_hdr_err),
      .o_lom(gold_o_lom),
      .o_mode_change(gold_o_mode_change),
      .o_rx_mode(gold_o_rx_mode),
      .o_rx_mode_valid(gold_o_rx_mode_valid)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_frame_begin(i_frame_begin),
      .i_frame_restart(i_frame_restart),
      .i_frame_m_sel(i_frame_m_sel),
      .i_frame_tag(i_frame_tag),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_ok(i_hdr_ok),
      .i_hdr_fields(i_hdr_fields),
      .i_hdr_tag(i_hdr_tag),
      .o_info_valid(gate_o_info_valid),
      .o_info_emit(gate_o_info_emit),
      .o_info_mode(gate_o_info_mode),
      .o_info_mfi(gate_o_info_mfi),
      .o_info_chain_start(gate_o_info_chain_start),
      .o_info_linked(gate_o_info_linked),
      .o_info_hdr_err(gate_o_info_hdr_err),
      .o_info_tag(gate_o_info_tag),
      .o_len_update(gate_o_len_update),
      .o_len_m_sel(gate_o_len_m_sel),
      .o_hdr_err(gate_o_hdr_err),
      .o_lom(gate_o_lom),
      .o_mode_change(gate_o_mode_change),
      .o_rx_mode(gate_o_rx_mode),
      .o_rx_mode_valid(gate_o_rx_mode_valid)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    if (started) begin
      assert (gold_o_info_valid == gate_o_info_valid);
      assert (gold_o_info_emit == gate_o_info_emit);
      assert (gold_o_info_mode == gate_o_info_mode);
      assert (gold_o_info_mfi == gate_o_info_mfi);
      assert (gold_o_info_chain_start == gate_o_info_chain_start);
      assert (gold_o_info_linked == gate_o_info_linked);
      assert (gold_o_info_hdr_err == gate_o_info_hdr_err);
      if (gold_o_info_valid) assert (gold_o_info_tag == gate_o_info_tag);
      assert (gold_o_len_update == gate_o_len_update);
      assert (gold_o_len_m_sel == gate_o_len_m_sel);
      assert (gold_o_hdr_err == gate_o_hdr_err);
      assert (gold_o_lom == gate_o_lom);
      assert (gold_o_mode_change == gate_o_mode_change);
      assert (gold_o_rx_mode == gate_o_rx_mode);
      assert (gold_o_rx_mode_valid == gate_o_rx_mode_valid);
    end
  end

endmodule

[file miter_sd.sv]
module msn_seq_miter (
    input wire i_clk,
    input wire i_rst_n,
    input wire i_srst,
    input wire i_sync,
    input wire i_loss,
    input wire i_frame_begin,
    input wire i_frame_restart,
    input wire [2:0] i_frame_m_sel,
    input wire i_frame_tag,
    input wire i_hdr_valid,
    input wire i_hdr_ok,
    input wire [44:0] i_hdr_fields,
    input wire i_hdr_tag
);

  wire gold_o_info_valid;
  wire gold_o_info_emit;
  wire [5:0] gold_o_info_mode;
  wire [7:0] gold_o_info_mfi;
  wire gold_o_info_chain_start;
  wire gold_o_info_linked;
  wire gold_o_info_hdr_err;
  wire gold_o_info_tag;
  wire gold_o_len_update;
  wire [2:0] gold_o_len_m_sel;
  wire gold_o_hdr_err;
  wire gold_o_lom;
  wire gold_o_mode_change;
  wire [5:0] gold_o_rx_mode;
  wire gold_o_rx_mode_valid;
  wire gate_o_info_valid;
  wire gate_o_info_emit;
  wire [5:0] gate_o_info_mode;
  wire [7:0] gate_o_info_mfi;
  wire gate_o_info_chain_start;
  wire gate_o_info_linked;
  wire gate_o_info_hdr_err;
  wire gate_o_info_tag;
  wire gate_o_len_update;
  wire [2:0] gate_o_len_m_sel;
  wire gate_o_hdr_err;
  wire gate_o_lom;
  wire gate_o_mode_change;
  wire [5:0] gate_o_rx_mode;
  wire gate_o_rx_mode_valid;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_frame_begin(i_frame_begin),
      .i_frame_restart(i_frame_restart),
      .i_frame_m_sel(i_frame_m_sel),
      .i_frame_tag(i_frame_tag),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_ok(i_hdr_ok),
      .i_hdr_fields(i_hdr_fields),
      .i_hdr_tag(i_hdr_tag),
      .o_info_valid(gold_o_info_valid),
      .o_info_emit(gold_o_info_emit),
      .o_info_mode(gold_o_info_mode),
      .o_info_mfi(gold_o_info_mfi),
      .o_info_chain_start(gold_o_info_chain_start),
      .o_info_linked(gold_o_info_linked),
      .o_info_hdr_err(gold_o_info_hdr_err),
      .o_info_tag(gold_o_info_tag),
      .o_len_update(gold_o_len_update),
      .o_len_m_sel(gold_o_len_m_sel),
      .o_hdr_err(gold_o_hdr_err),
      .o_lom(gold_o_lom),
      .o_mode_change(gold_o_mode_change),
      .o_rx_mode(gold_o_rx_mode),
      .o_rx_mode_valid(gold_o_rx_mode_valid)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_sync(i_sync),
      .i_loss(i_loss),
      .i_frame_begin(i_frame_begin),
      .i_frame_restart(i_frame_restart),
      .i_frame_m_sel(i_frame_m_sel),
      .i_frame_tag(i_frame_tag),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_ok(i_hdr_ok),
      .i_hdr_fields(i_hdr_fields),
      .i_hdr_tag(i_hdr_tag),
      .o_info_valid(gate_o_info_valid),
      .o_info_emit(gate_o_info_emit),
      .o_info_mode(gate_o_info_mode),
      .o_info_mfi(gate_o_info_mfi),
      .o_info_chain_start(gate_o_info_chain_start),
      .o_info_linked(gate_o_info_linked),
      .o_info_hdr_err(gate_o_info_hdr_err),
      .o_info_tag(gate_o_info_tag),
      .o_len_update(gate_o_len_update),
      .o_len_m_sel(gate_o_len_m_sel),
      .o_hdr_err(gate_o_hdr_err),
      .o_lom(gate_o_lom),
      .o_mode_change(gate_o_mode_change),
      .o_rx_mode(gate_o_rx_mode),
      .o_rx_mode_valid(gate_o_rx_mode_valid)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    if (started) begin
      assert (gold_o_info_valid == gate_o_info_valid);
      assert (gold_o_info_emit == gate_o_info_emit);
      assert (gold_o_info_mode == gate_o_info_mode);
      assert (gold_o_info_mfi == gate_o_info_mfi);
      assert (gold_o_info_chain_start == gate_o_info_chain_start);
      assert (gold_o_info_linked == gate_o_info_linked);
      assert (gold_o_info_hdr_err == gate_o_info_hdr_err);
      if (gold_o_info_valid) assert (gold_o_info_tag == gate_o_info_tag);
      assert (gold_o_len_update == gate_o_len_update);
      assert (gold_o_len_m_sel == gate_o_len_m_sel);
      assert (gold_o_hdr_err == gate_o_hdr_err);
      assert (gold_o_lom == gate_o_lom);
      assert (gold_o_mode_change == gate_o_mode_change);
      assert (gold_o_rx_mode == gate_o_rx_mode);
      assert (gold_o_rx_mode_valid == gate_o_rx_mode_valid);
    end
  end

endmodule
