// Top-level testbench of the SD build.
module tb_msn_fec_sd
  import msn_pkg::*;
  import msn_tb_pkg::*;
();

  localparam int RESET_CYCLES = 8;
  localparam logic [31:0] ID_SD = 32'h4D53_0002;
  localparam logic [31:0] TX_CFG_RESET_SD = 32'h0000_0001;
  localparam longint FRAME_SAMPLES = longint'(HDR_W) + longint'(SD_N * SD_N);
  localparam longint WORD_SAMPLES = longint'(SD_LINE_SAMPLES);
  localparam int LOCK_FRAMES_MAX = 3;
  localparam int SETTLE_FRAMES = 8;  // empty frames after the last client word, past the latency
  localparam int DRAIN_CYCLES = 1500;  // line held before the counter snapshot
  localparam int TRANSIT_MARGIN = 3 * SD_MIN_FRAME_CYCLES + 256 + SD_SLOTS;

  // 200 Gb/s of payload: 125/288 client word and 285/352 line word per cycle (126.7 cycles per
  // frame). At 51/62, 102 line words take exactly 124 cycles, the closest frame starts allowed.
  localparam int CLIENT_STEP = 125;
  localparam int CLIENT_PERIOD = 288;
  localparam int PACE_STEP = 285;
  localparam int PACE_PERIOD = 352;
  localparam int PACE_MIN_STEP = 51;
  localparam int PACE_MIN_PERIOD = 62;

  // CLOCK AND RESET
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  // The units take i_rst_n through flops of the top that hold no value before the first edge, so
  // the assertions of the design are switched on after it.
  initial begin
    $assertoff(0, dut);
    @(posedge i_clk);
    @(negedge i_clk);
    $asserton(0, dut);
  end

  // DUT PORTS
  logic [       CLIENT_W-1:0] i_tx_tdata;
  logic                       i_tx_tvalid;
  logic                       o_tx_tready;
  logic [       CLIENT_W-1:0] o_rx_tdata;
  logic                       o_rx_tvalid;
  logic                       o_rx_tuser;
  logic [SD_LINE_SAMPLES-1:0] o_tx_line_data;
  logic                       o_tx_line_valid;
  logic                       i_tx_line_ready;
  logic [   SD_RX_LINE_W-1:0] i_rx_line_data;
  logic                       i_rx_line_valid;
  logic                       i_psel;
  logic                       i_penable;
  logic                       i_pwrite;
  logic [               11:0] i_paddr;
  logic [               31:0] i_pwdata;
  logic [                3:0] i_pstrb;
  logic [               31:0] o_prdata;
  logic                       o_pready;
  logic                       o_pslverr;
  logic                       o_irq;

  msn_fec_sd dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tx_tdata     (i_tx_tdata),
      .i_tx_tvalid    (i_tx_tvalid),
      .o_tx_tready    (o_tx_tready),
      .o_rx_tdata     (o_rx_tdata),
      .o_rx_tvalid    (o_rx_tvalid),
      .o_rx_tuser     (o_rx_tuser),
      .o_tx_line_data (o_tx_line_data),
      .o_tx_line_valid(o_tx_line_valid),
      .i_tx_line_ready(i_tx_line_ready),
      .i_rx_line_data (i_rx_line_data),
      .i_rx_line_valid(i_rx_line_valid),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq)
  );

  // MODELS
  // CTRL soft reset bits as last written, updated after the edge that completes the write
  logic tx_held = 1'b0;
  logic rx_held = 1'b0;

  msn_tb_client_source client (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_tdata (i_tx_tdata),
      .o_tvalid(i_tx_tvalid),
      .i_tready(o_tx_tready)
  );

  msn_tb_sd_line line (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tx_held (tx_held),
      .i_tx_data (o_tx_line_data),
      .i_tx_valid(o_tx_line_valid),
      .o_tx_ready(i_tx_line_ready),
      .o_rx_data (i_rx_line_data),
      .o_rx_valid(i_rx_line_valid)
  );

  msn_tb_client_sink sink (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rx_tdata (o_rx_tdata),
      .i_rx_tvalid(o_rx_tvalid),
      .i_rx_tuser (o_rx_tuser),
      .i_tx_tdata (i_tx_tdata),
      .i_tx_tvalid(i_tx_tvalid),
      .i_tx_tready(o_tx_tready)
  );

  msn_tb_apb_master apb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_psel   (i_psel),
      .o_penable(i_penable),
      .o_pwrite (i_pwrite),
      .o_paddr  (i_paddr),
      .o_pwdata (i_pwdata),
      .o_pstrb  (i_pstrb),
      .i_prdata (o_prdata),
      .i_pready (o_pready),
      .i_pslverr(o_pslverr)
  );

  msn_tb_reset_watch reset_watch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tx_tvalid(i_tx_tvalid),
      .i_tx_tready(o_tx_tready),
      .i_tx_index (i_tx_tdata[31:0]),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pready   (o_pready)
  );

  msn_tb_sd_rx_dump rx_dump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rx_held   (rx_held),
      .i_line_data (i_rx_line_data),
      .i_line_valid(i_rx_line_valid),
      .i_rx_tdata  (o_rx_tdata),
      .i_rx_tvalid (o_rx_tvalid),
      .i_rx_tuser  (o_rx_tuser)
  );

  msn_tb_sd_tx_dump tx_dump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line_data (o_tx_line_data),
      .i_line_valid(o_tx_line_valid),
      .i_line_ready(i_tx_line_ready),
      .i_tdata     (i_tx_tdata),
      .i_tvalid    (i_tx_tvalid),
      .i_tready    (o_tx_tready)
  );

  // TEST SETTINGS
  string test_name;
  string dump_dir;
  int seed = 1;
  longint timeout = 0;
  bit noisy = 1'b0;
  real ebn0_db = 0.0;
  int frames = 0;
  int offset = 0;
  int rotation = 0;
  int pace_step = PACE_STEP;
  int pace_period = PACE_PERIOD;

  // RUN STATE
  longint edge_count = 0;
  logic [31:0] ctrl_value = '0;
  longint unsigned counter_base[cnt_index_e];  // counters at the start of the dump
  longint latency_reads = 0;
  string results[$];

  // CYCLE COUNT AND WATCHDOG
  always @(posedge i_clk) begin
    edge_count <= edge_count + 1;
    if (timeout != 0 && edge_count >= timeout)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, edge_count);
  end

  // edge number of the rising edge the calling thread has just resumed on
  function automatic longint now();
    return edge_count + 1;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  // cycles per frame at the current pace
  function automatic real frame_cycles();
    return real'(FRAME_SAMPLES) / real'(WORD_SAMPLES) * real'(line.pace_period) /
        real'(line.pace_step);
  endfunction

  function automatic longint frames_to_cycles(real count);
    return longint'($ceil(count * frame_cycles()));
  endfunction

  `include "tb_msn_fec_sd_regs.svh"
  `include "tb_msn_fec_sd_common.svh"
  `include "tb_msn_fec_sd_commit.svh"
  `include "tb_msn_fec_sd_tests.svh"

  // TEST SELECTION
  initial begin
    string pace_text;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = ".";
    noisy = bit'($value$plusargs("ebn0=%f", ebn0_db));
    if (!$value$plusargs("frames=%d", frames)) frames = 20;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("rotation=%d", rotation)) rotation = 0;
    if (rotation != 0 && rotation != 180)
      $fatal(1, "+rotation=%0d: the SD line takes 0 or 180", rotation);
    if ($value$plusargs("pace=%s", pace_text)) begin
      if ($sscanf(
              pace_text, "%d/%d", pace_step, pace_period
          ) != 2 || pace_step <= 0 || pace_step > pace_period)
        $fatal(1, "+pace=%s is not WORDS/CYCLES", pace_text);
    end
    void'($urandom(seed));

    timeout = 60_000 + frames_to_cycles(1.0) * (longint'(frames) + 40) * 2;
    void'($value$plusargs("timeout=%d", timeout));

    line.set_pace(pace_step, pace_period);
    line.set_channel(noisy, ebn0_db);
    line.invert      = rotation == 180;
    client.mode      = SOURCE_RATE;
    client.rate_step = CLIENT_STEP;
    client.rate_word = CLIENT_PERIOD;
    void'($system({"mkdir -p ", dump_dir}));
    sink.open_dump({dump_dir, "/rx_client.hex"});
    apply_reset(RESET_CYCLES);

    case (test_name)
      "sd_regs_reset": test_regs_reset();
      "sd_loopback": test_loopback();
      "sd_lock": test_lock();
      "sd_overrun": test_overrun();
      "sd_overrun_long": test_overrun_long();
      "sd_loss": test_loss();
      "sd_srst": test_srst();
      "sd_rst_por": test_rst_por();
      "sd_rst_pulse": test_rst_pulse();
      "sd_tx_srst": test_tx_srst();
      "sd_burst_srst": test_burst_srst();
      "sd_prbs": test_prbs();
      "sd_prbs_err": test_prbs_err();
      "sd_irq": test_irq();
      "sd_cnt_snapshot": test_cnt_snapshot();
      "sd_tx_commit_frame": test_tx_commit_frame();
      "sd_rx_cfg_traffic": test_rx_cfg_traffic();
      "sd_tx_commit_edge": test_tx_commit_edge();
      "sd_rx_prbs_commit": test_rx_prbs_commit();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    sink.close_dump();
    write_results();
    $display("TEST PASSED");
    $finish;
  end

  // PORT ASSERTIONS
  // The transfer ports and the interrupt are low while i_rst_n is low and in the first cycle
  // after the release.
  logic reset_seen = 1'b0;
  logic tx_held_seen = 1'b0;
  logic rx_held_seen = 1'b0;

  always @(posedge i_clk) begin
    reset_seen   <= !i_rst_n;
    tx_held_seen <= tx_held;
    rx_held_seen <= rx_held;
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n || reset_seen |->
    !o_tx_tready && !o_tx_line_valid && !o_rx_tvalid && !o_pready && !o_pslverr && !o_irq)
  else
    $fatal(
        1,
        "reset: tready %0d line valid %0d rx valid %0d pready %0d pslverr %0d irq %0d",
        o_tx_tready,
        o_tx_line_valid,
        o_rx_tvalid,
        o_pready,
        o_pslverr,
        o_irq
    );

  a_rx_srst_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_held && rx_held_seen |-> !o_rx_tvalid)
  else $fatal(1, "receive client word in RX soft reset");

  a_tx_srst_tready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_held |-> !o_tx_tready)
  else $fatal(1, "o_tx_tready high with CTRL.TX_SRST set");

  a_rx_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_irq, o_rx_tvalid}
  ) && (!o_rx_tvalid || !$isunknown(
      {o_rx_tuser, o_rx_tdata}
  )))
  else $fatal(1, "unknown receive output or interrupt");

endmodule
