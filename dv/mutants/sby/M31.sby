[options]
mode prove
timeout 3600

[engines]
abc &get -n; &scorr; &put; scorr; pdr

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_prbs_checker.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_prbs_checker
hierarchy -top msn_prbs_checker
proc
rename msn_prbs_checker gold
design -save gold
design -reset
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_prbs_checker.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_prbs_checker
hierarchy -top msn_prbs_checker
proc
rename msn_prbs_checker gate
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
    input wire i_enable,
    input wire i_valid,
    input wire [1023:0] i_word
);

  wire [15:0] gold_o_err_add;
  wire gold_o_error;
  wire gold_o_lock;
  wire gold_o_lock_loss;
  wire [15:0] gate_o_err_add;
  wire gate_o_error;
  wire gate_o_lock;
  wire gate_o_lock_loss;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_enable(i_enable),
      .i_valid(i_valid),
      .i_word(i_word),
      .o_err_add(gold_o_err_add),
      .o_error(gold_o_error),
      .o_lock(gold_o_lock),
      .o_lock_loss(gold_o_lock_loss)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_enable(i_enable),
      .i_valid(i_valid),
      .i_word(i_word),
      .o_err_add(gate_o_err_add),
      .o_error(gate_o_error),
      .o_lock(gate_o_lock),
      .o_lock_loss(gate_o_lock_loss)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    if (started) begin
      assert (gold_o_err_add == gate_o_err_add);
      assert (gold_o_error == gate_o_error);
      assert (gold_o_lock == gate_o_lock);
      assert (gold_o_lock_loss == gate_o_lock_loss);
    end
  end

endmodule
