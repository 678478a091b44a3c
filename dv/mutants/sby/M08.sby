[options]
mode prove
depth 3
timeout 3600

[engines]
smtbmc z3

[script]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_tx_ingress.sv -y @GOLD@/rtl -y @GOLD@/rtl/ram --libext .sv --top msn_tx_ingress
hierarchy -top msn_tx_ingress
proc
expose -cut w:bank_rd_data
expose w:bank_wr_en w:bank_wr_addr w:in_data_r w:bank_rd_en w:bank_rd_addr
delete -output w:bank_rd_data
flatten
opt_clean
expose -dff
rename msn_tx_ingress gold
design -save gold
design -reset
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_tx_ingress.sv -y @GATE@/rtl -y @GATE@/rtl/ram --libext .sv --top msn_tx_ingress
hierarchy -top msn_tx_ingress
proc
expose -cut w:bank_rd_data
expose w:bank_wr_en w:bank_wr_addr w:in_data_r w:bank_rd_en w:bank_rd_addr
delete -output w:bank_rd_data
flatten
opt_clean
expose -dff -cut w:* x:* %d w:fetch_first_r %d w:queue_r %d
expose -dff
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
  wire gold_in_valid_r;
  wire [9:0] gold_wr_ptr_r;
  wire [9:0] gold_rd_ptr_r;
  wire [1:0] gold_read_count_r;
  wire gold_read_first_r;
  wire [1:0] gold_read_en_r;
  wire [1:0] gold_fetch_count_r;
  wire gold_fetch_first_r;
  wire [2047:0] gold_fetch_data_r;
  wire [3:0] gold_queue_count_r;
  wire [8191:0] gold_queue_r;
  wire [1:0] gold_head_valid_r;
  wire [9:0] gold_level_r;
  wire gold_tready_r;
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
  wire gate_in_valid_r;
  wire [9:0] gate_wr_ptr_r;
  wire [9:0] gate_rd_ptr_r;
  wire [1:0] gate_read_count_r;
  wire gate_read_first_r;
  wire [1:0] gate_read_en_r;
  wire [1:0] gate_fetch_count_r;
  wire gate_fetch_first_r;
  wire [2047:0] gate_fetch_data_r;
  wire [3:0] gate_queue_count_r;
  wire [8191:0] gate_queue_r;
  wire [1:0] gate_head_valid_r;
  wire [9:0] gate_level_r;
  wire gate_tready_r;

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
      .bank_rd_addr(gold_bank_rd_addr),
      .in_valid_r(gold_in_valid_r),
      .wr_ptr_r(gold_wr_ptr_r),
      .rd_ptr_r(gold_rd_ptr_r),
      .read_count_r(gold_read_count_r),
      .read_first_r(gold_read_first_r),
      .read_en_r(gold_read_en_r),
      .fetch_count_r(gold_fetch_count_r),
      .fetch_first_r(gold_fetch_first_r),
      .fetch_data_r(gold_fetch_data_r),
      .queue_count_r(gold_queue_count_r),
      .queue_r(gold_queue_r),
      .head_valid_r(gold_head_valid_r),
      .level_r(gold_level_r),
      .tready_r(gold_tready_r)
  );

  gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst(i_srst),
      .i_tx_tdata(i_tx_tdata),
      .i_tx_tvalid(i_tx_tvalid),
      .i_pop(i_pop),
      .\bank_rd_data.i (cut_bank_rd_data),
      .\in_valid_r.i (gold_in_valid_r),
      .\wr_ptr_r.i (gold_wr_ptr_r),
      .\rd_ptr_r.i (gold_rd_ptr_r),
      .\read_count_r.i (gold_read_count_r),
      .\read_first_r.i (gold_read_first_r),
      .\read_en_r.i (gold_read_en_r),
      .\fetch_count_r.i (gold_fetch_count_r),
      .\fetch_data_r.i (gold_fetch_data_r),
      .\queue_count_r.i (gold_queue_count_r),
      .\head_valid_r.i (gold_head_valid_r),
      .\level_r.i (gold_level_r),
      .\tready_r.i (gold_tready_r),
      .o_tx_tready(gate_o_tx_tready),
      .o_level(gate_o_level),
      .o_head_valid(gate_o_head_valid),
      .o_head_data(gate_o_head_data),
      .o_word_taken(gate_o_word_taken),
      .in_data_r(gate_in_data_r),
      .bank_wr_en(gate_bank_wr_en),
      .bank_wr_addr(gate_bank_wr_addr),
      .bank_rd_en(gate_bank_rd_en),
      .bank_rd_addr(gate_bank_rd_addr),
      .in_valid_r(gate_in_valid_r),
      .wr_ptr_r(gate_wr_ptr_r),
      .rd_ptr_r(gate_rd_ptr_r),
      .read_count_r(gate_read_count_r),
      .read_first_r(gate_read_first_r),
      .read_en_r(gate_read_en_r),
      .fetch_count_r(gate_fetch_count_r),
      .fetch_first_r(gate_fetch_first_r),
      .fetch_data_r(gate_fetch_data_r),
      .queue_count_r(gate_queue_count_r),
      .queue_r(gate_queue_r),
      .head_valid_r(gate_head_valid_r),
      .level_r(gate_level_r),
      .tready_r(gate_tready_r)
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
    assert (gold_in_valid_r == gate_in_valid_r);
    assert (gold_wr_ptr_r == gate_wr_ptr_r);
    assert (gold_rd_ptr_r == gate_rd_ptr_r);
    assert (gold_read_count_r == gate_read_count_r);
    assert (gold_read_first_r == gate_read_first_r);
    assert (gold_read_en_r == gate_read_en_r);
    assert (gold_fetch_count_r == gate_fetch_count_r);
    assert (gold_fetch_first_r == gate_fetch_first_r || gold_fetch_count_r == 2'd0);
    assert (gold_fetch_data_r == gate_fetch_data_r);
    assert (gold_queue_count_r == gate_queue_count_r);
    assert (gold_queue_r[8191:7168] == gate_queue_r[8191:7168] || gold_queue_count_r <= 4'd0);
    assert (gold_queue_r[7167:6144] == gate_queue_r[7167:6144] || gold_queue_count_r <= 4'd1);
    assert (gold_queue_r[6143:5120] == gate_queue_r[6143:5120] || gold_queue_count_r <= 4'd2);
    assert (gold_queue_r[5119:4096] == gate_queue_r[5119:4096] || gold_queue_count_r <= 4'd3);
    assert (gold_queue_r[4095:3072] == gate_queue_r[4095:3072] || gold_queue_count_r <= 4'd4);
    assert (gold_queue_r[3071:2048] == gate_queue_r[3071:2048] || gold_queue_count_r <= 4'd5);
    assert (gold_queue_r[2047:1024] == gate_queue_r[2047:1024] || gold_queue_count_r <= 4'd6);
    assert (gold_queue_r[1023:0] == gate_queue_r[1023:0] || gold_queue_count_r <= 4'd7);
    assert (gold_head_valid_r == gate_head_valid_r);
    assert (gold_level_r == gate_level_r);
    assert (gold_tready_r == gate_tready_r);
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
