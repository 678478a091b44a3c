[tasks]
hd
sd

[options]
mode prove
timeout 3600

[engines]
abc &get -n; &scorr; &put; scorr; pdr

[script]
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_aligner.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_aligner
hd: hierarchy -top msn_rx_aligner
hd: proc
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_rx_aligner.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_rx_aligner
sd: hierarchy -top msn_rx_aligner
sd: proc
rename msn_rx_aligner gold
design -save gold
design -reset
hd: read_slang -D SYNTHESIS -G BUILD_SD=0 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_aligner.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_aligner
hd: hierarchy -top msn_rx_aligner
hd: proc
sd: read_slang -D SYNTHESIS -G BUILD_SD=1 @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_rx_aligner.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_rx_aligner
sd: hierarchy -top msn_rx_aligner
sd: proc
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
      .o_sync_gained(gold_o_sync_gained)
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
      .o_data(gate_o_data),
      .o_valid(gate_o_valid),
      .o_frame_start(gate_o_frame_start),
      .o_frame_pos(gate_o_frame_pos),
      .o_sync(gate_o_sync),
      .o_m_sel(gate_o_m_sel),
      .o_state(gate_o_state),
      .o_rotation(gate_o_rotation),
      .o_loss(gate_o_loss),
      .o_sync_gained(gate_o_sync_gained)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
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
      .o_sync_gained(gold_o_sync_gained)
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
      .o_data(gate_o_data),
      .o_valid(gate_o_valid),
      .o_frame_start(gate_o_frame_start),
      .o_frame_pos(gate_o_frame_pos),
      .o_sync(gate_o_sync),
      .o_m_sel(gate_o_m_sel),
      .o_state(gate_o_state),
      .o_rotation(gate_o_rotation),
      .o_loss(gate_o_loss),
      .o_sync_gained(gate_o_sync_gained)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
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
