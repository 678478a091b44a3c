// Top-level testbench of the HD build.
module tb_msn_fec_hd
  import msn_pkg::*;
  import msn_tb_pkg::*;
#(
    parameter int ENGINES = 64
);

  localparam int RESET_CYCLES = 8;
  localparam longint DRAIN_MARGIN = 64;  // cycles of pipeline allowed on top of a drain
  localparam int LOCK_FRAMES_MAX = 3;
  localparam int LATENCY_MARGIN = 256;
  localparam int WINDOW_MAX = 8;
  localparam longint ALIGN_BITS = longint'(ALIGN_W);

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
  logic [ CLIENT_W-1:0] i_tx_tdata;
  logic                 i_tx_tvalid;
  logic                 o_tx_tready;
  logic [ CLIENT_W-1:0] o_rx_tdata;
  logic                 o_rx_tvalid;
  logic                 o_rx_tuser;
  logic [HD_LINE_W-1:0] o_tx_line_data;
  logic                 o_tx_line_valid;
  logic                 i_tx_line_ready;
  logic [HD_LINE_W-1:0] i_rx_line_data;
  logic                 i_rx_line_valid;
  logic                 i_psel;
  logic                 i_penable;
  logic                 i_pwrite;
  logic [         11:0] i_paddr;
  logic [         31:0] i_pwdata;
  logic [          3:0] i_pstrb;
  logic [         31:0] o_prdata;
  logic                 o_pready;
  logic                 o_pslverr;
  logic                 o_irq;

  msn_fec_hd #(
      .ENGINES(ENGINES)
  ) dut (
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

  msn_tb_line_sink line (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_tx_held(tx_held),
      .i_data   (o_tx_line_data),
      .i_valid  (o_tx_line_valid),
      .o_ready  (i_tx_line_ready)
  );

  msn_tb_frame_monitor monitor (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (o_tx_line_data),
      .i_valid(o_tx_line_valid),
      .i_ready(i_tx_line_ready)
  );

  msn_tb_rx_driver receiver (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_data       (o_tx_line_data),
      .i_tx_valid      (o_tx_line_valid),
      .i_tx_ready      (i_tx_line_ready),
      .i_tx_stream_bits(monitor.stream_bits),
      .i_tx_frame_start(monitor.next_frame_start),
      .o_data          (i_rx_line_data),
      .o_valid         (i_rx_line_valid)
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

  msn_tb_rx_dump #(
      .ENGINES(ENGINES)
  ) rx_dump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rx_held   (rx_held),
      .i_line_data (i_rx_line_data),
      .i_line_valid(i_rx_line_valid),
      .i_rx_tdata  (o_rx_tdata),
      .i_rx_tvalid (o_rx_tvalid),
      .i_rx_tuser  (o_rx_tuser)
  );

  // TEST SETTINGS
  string                  test_name;
  string                  dump_dir;
  string                  cases_dir;
  int                     seed = 1;
  longint                 timeout = 0;
  mode_t                  test_mode = MODE_RESET;

  // RUN STATE
  longint                 edge_count = 0;
  logic            [31:0] ctrl_value = '0;
  logic            [31:0] tx_cfg_shadow = TX_CFG_RESET;
  logic            [31:0] tx_user_shadow = '0;
  string                  results                      [$];

  // TRANSMIT FRAME COUNT
  // CNT_TX_FRAMES when the current segment started, read while the transmit path was held
  longint unsigned        tx_frames_base = 0;
  tx_sample_t             tx_samples                   [$];
  int                     tx_samples_checked = 0;

  // DUMP SEGMENTS
  // Every transmit reset starts a new line stream, dumped into its own folder.
  int                     segment = 0;
  bit                     segment_open = 1'b0;
  string                  segment_dir;
  string                  segment_start;
  string                  segment_commits;
  longint                 segment_start_edge = 0;
  logic            [31:0] segment_cfg;
  logic            [31:0] segment_user;
  string                  segment_keys                 [$];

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

  `include "tb_msn_fec_hd_common.svh"
  `include "tb_msn_fec_hd_tx.svh"
  `include "tb_msn_fec_hd_rx.svh"
  `include "tb_msn_fec_hd_dec.svh"
  `include "tb_msn_fec_hd_regs.svh"
  `include "tb_msn_fec_hd_prbs.svh"

  // TEST SELECTION
  initial begin
    string mode_text;
    string rate_text;
    int    rotation;
    int    offset;
    int    slip_frames;
    int    slip_bits;
    real   error_rate;
    string case_name;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = ".";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if ($value$plusargs("mode=%s", mode_text)) begin
      if (mode_text.substr(0, 1) == "0x") mode_text = mode_text.substr(2, mode_text.len() - 1);
      test_mode = mode_t'(6'(mode_text.atohex()));
    end
    if ($value$plusargs("rate=%s", rate_text)) begin
      if ($sscanf(
              rate_text, "%d/%d", client.rate_step, client.rate_word
          ) != 2 || client.rate_word <= 0)
        $fatal(1, "+rate=%s is not STEP/WORD", rate_text);
    end
    if (!$value$plusargs("rotation=%d", rotation)) rotation = 0;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("ber=%f", error_rate)) error_rate = 0.0;
    if (!$value$plusargs("slip_frames=%d", slip_frames)) slip_frames = 10;
    if (!$value$plusargs("slip_bits=%d", slip_bits)) slip_bits = 0;
    if (!$value$plusargs("rx_gap=%d", receiver.gap_percent)) receiver.gap_percent = 0;
    if (test_mode.code != CODE_HD || !mode_valid(test_mode))
      $fatal(1, "+mode=%s is not an HD mode", mode_text);
    void'($urandom(seed));

    case (test_name)
      "tx_modes", "rx_lock", "rx_case", "prbs_e2e": timeout = 400_000;
      "irq": timeout = 1_000_000;
      default: timeout = 100_000;
    endcase
    void'($value$plusargs("timeout=%d", timeout));

    line.mode = READY_HOLD;
    void'($system({"mkdir -p ", dump_dir}));
    sink.open_dump({dump_dir, "/rx_client.hex"});
    apply_reset(RESET_CYCLES);
    check_engines();
    rx_configure();

    // Each test is forked so that Verilator emits it as a separate coroutine, and the C++ compiler
    // builds the tests in parallel. Called directly, every test task is inlined into this block,
    // which then compiles as one function of about 19 MB on a single core. The branch starts at
    // once and the join resumes here in the time step the test ends, so timing is unchanged.
    case (test_name)
      "tx_modes":
      fork
        test_tx_modes();
      join
      "tx_rate":
      fork
        test_tx_rate();
      join
      "tx_stall":
      fork
        test_tx_stall();
      join
      "tx_srst":
      fork
        test_tx_srst();
      join
      "tx_backpressure":
      fork
        test_tx_backpressure();
      join
      "tx_prbs":
      fork
        test_tx_prbs();
      join
      "regs_reset":
      fork
        test_regs_reset();
      join
      "rx_loopback":
      fork
        test_rx_loopback(rotation, offset, error_rate, slip_frames, slip_bits);
      join
      "rx_latency":
      fork
        test_rx_latency(error_rate);
      join
      "rx_lock":
      fork
        test_rx_lock();
      join
      "rx_srst":
      fork
        test_rx_srst(rotation, offset);
      join
      "rx_longrun":
      fork
        test_rx_longrun(rotation, offset, error_rate);
      join
      "dec_srst":
      fork
        test_dec_srst();
      join
      "rx_cfg_limit":
      fork
        test_rx_cfg_limit(error_rate);
      join
      "irq":
      fork
        test_irq();
      join
      "cnt_snapshot":
      fork
        test_cnt_snapshot();
      join
      "tx_commit_frame":
      fork
        test_tx_commit_frame();
      join
      "tx_commit_edge":
      fork
        test_tx_commit_edge();
      join
      "rx_cfg_traffic":
      fork
        test_rx_cfg_traffic(error_rate);
      join
      "rx_cfg_early":
      fork
        test_rx_cfg_early(error_rate);
      join
      "rst_loopback":
      fork
        test_rst_loopback();
      join
      "rst_pulse":
      fork
        test_rst_pulse();
      join
      "prbs_e2e":
      fork
        test_prbs_e2e();
      join
      "rx_mode_loop":
      fork
        test_rx_mode_loop(error_rate);
      join
      "rx_case": begin
        if (!$value$plusargs("case=%s", case_name)) $fatal(1, "rx_case needs +case=NAME");
        fork
          test_rx_case(case_name);
        join
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (rx_dump.enabled) rx_dump_finish();
    sink.close_dump();
    write_test_files();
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

  // tx_held is set by the edge that completes the CTRL write, so it is first sampled in the cycle
  // after the write, and tx_held_seen in the second cycle.
  a_tx_srst_tready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_held |-> !o_tx_tready)
  else $fatal(1, "o_tx_tready high with CTRL.TX_SRST set%s", tx_held_seen ? "" : " (first cycle)");

  a_tx_srst_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_held && tx_held_seen |-> !o_tx_line_valid)
  else $fatal(1, "o_tx_line_valid high from the second cycle after the CTRL.TX_SRST write");

  a_rx_srst_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_held && rx_held_seen |-> !o_rx_tvalid)
  else $fatal(1, "receive client word in RX soft reset");

  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_irq))
  else $fatal(1, "o_irq unknown");

endmodule
