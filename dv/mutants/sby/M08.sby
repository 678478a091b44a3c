[options]
mode prove
timeout 3600

[engines]
abc &get -n; &scorr; &put; scorr; pdr

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_tx_ingress.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_tx_ingress
hierarchy -top msn_tx_ingress
proc
expose -cut w:bank_rd_data
expose w:bank_wr_en w:bank_wr_addr w:in_data_r w:bank_rd_en w:bank_rd_addr
rename msn_tx_ingress gold
design -save gold
design -reset
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_tx_ingress.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_tx_ingress
hierarchy -top msn_tx_ingress
proc
expose -cut w:bank_rd_data
expose w:bank_wr_en w:bank_wr_addr w:in_data_r w:bank_rd_en w:bank_rd_addr
rename msn_tx_ingress gate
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
    input wire [1023:0] i_tx_tdata,
    input wire i_tx_tvalid,
    input wire [1:0] i_pop,
    input wire [2047:0] cut_bank_rd_data
);

  wire gold_o_tx_tready;
  wire [9:0] gold_o_level;
  wire [1:0] gold_o_head_valid;
  wire [2047:0] gold_o_head_data;
  wire gold_o_word_taken;
  wire [1023:0] gold_in_data_r;
  wire [1:0] gold_bank_wr_en;
  wire [7:0] gold_bank_wr_addr;
  wire [1:0] gold_bank_rd_en;
  wire [15:0] gold_bank_rd_addr;
  wire gate_o_tx_tready;
  wire [9:0] gate_o_level;
  wire [1:0] gate_o_head_valid;
  wire [2047:0] gate_o_head_data;
  wire gate_o_word_taken;
  wire [1023:0] gate_in_data_r;
  wire [1:0] gate_bank_wr_en;
  wire [7:0] gate_bank_wr_addr;
  wire [1:0] gate_bank_rd_en;
  wire [15:0] gate_bank_rd_addr;

  gold u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_tx_tdata(i_tx_tdata),
      .i_tx_tvalid(i_tx_tvalid),
      .i_pop(i_pop),
      .\bank_rd_data.i (cut_bank_rd_data),
      .o_tx_tready(gold_o_tx_tready),
      .o_level(gold_o_level),
      .o_head_valid(gold_o_head_valid),
      .o_head_data(gold_o_head_data),
      .o_word_taken(gold_o_word_taken),
      .in_data_r(gold_in_data_r),
      .bank_wr_en(gold_bank_wr_en),
      .bank_wr_addr(gold_bank_wr_addr),
      .bank_rd_en(gold_bank_rd_en),
      .bank_rd_addr(gold_bank_rd_addr)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_tx_tdata(i_tx_tdata),
      .i_tx_tvalid(i_tx_tvalid),
      .i_pop(i_pop),
      .\bank_rd_data.i (cut_bank_rd_data),
      .o_tx_tready(gate_o_tx_tready),
      .o_level(gate_o_level),
      .o_head_valid(gate_o_head_valid),
      .o_head_data(gate_o_head_data),
      .o_word_taken(gate_o_word_taken),
      .in_data_r(gate_in_data_r),
      .bank_wr_en(gate_bank_wr_en),
      .bank_wr_addr(gate_bank_wr_addr),
      .bank_rd_en(gate_bank_rd_en),
      .bank_rd_addr(gate_bank_rd_addr)
  );

  reg started;

  initial started = 1'b0;

  always @(posedge i_clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!i_rst_n);
    assume ({30'b0, i_pop} <= {31'b0, gold_o_head_valid[0]} + {31'b0, gold_o_head_valid[1]});
    assert (gold_in_data_r == gate_in_data_r);
    assert (gold_bank_wr_en == gate_bank_wr_en);
    assert (gold_bank_wr_addr == gate_bank_wr_addr);
    assert (gold_bank_rd_en == gate_bank_rd_en);
    assert (gold_bank_rd_addr == gate_bank_rd_addr);
    if (started) begin
      assert (gold_o_tx_tready == gate_o_tx_tready);
      assert (gold_o_level == gate_o_level);
      assert (gold_o_head_valid == gate_o_head_valid);
      if (gold_o_head_valid[0]) assert (gold_o_head_data[1023:0] == gate_o_head_data[1023:0]);
      if (gold_o_head_valid[1]) assert (gold_o_head_data[2047:1024] == gate_o_head_data[2047:1024]);
      assert (gold_o_word_taken == gate_o_word_taken);
    end
  end

endmodule
