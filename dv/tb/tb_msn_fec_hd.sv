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

  msn_tb_rx_dump #(
      .ENGINES(ENGINES)
  ) rx_dump (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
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

  // REGISTER ACCESS
  task automatic reg_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic error;
    apb.write(address, data, strobe, error);
    if (error) $fatal(1, "APB write of 0x%03h returned pslverr", address);
    case (address)
      REG_CTRL: begin
        if (strobe[0]) ctrl_value[7:0] = data[7:0] & CTRL_MASK[7:0];
        tx_held <= ctrl_value[0];
        rx_held <= ctrl_value[1];
      end
      REG_TX_CFG: tx_cfg_shadow = apply_strobe(tx_cfg_shadow, data, strobe) & TX_CFG_MASK;
      REG_TX_OH_USER: tx_user_shadow = apply_strobe(tx_user_shadow, data, strobe);
      REG_TX_COMMIT: begin
        if (strobe[0] && data[0] && hd_cfg_valid(tx_cfg_shadow))
          segment_commits = {
            segment_commits,
            (segment_commits.len() != 0) ? "," : "",
            $sformatf(
                "%0d:0x%03h:0x%08h", now() - segment_start_edge, tx_cfg_shadow, tx_user_shadow
            )
          };
      end
      default: ;
    endcase
  endtask

  task automatic reg_read(logic [11:0] address, output logic [31:0] data);
    logic error;
    apb.read(address, data, error);
    if (error) $fatal(1, "APB read of 0x%03h returned pslverr", address);
  endtask

  task automatic reg_expect(logic [11:0] address, logic [31:0] expected,
                            logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & mask) !== (expected & mask))
      $fatal(
          1,
          "register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
          address,
          data,
          expected,
          mask
      );
  endtask

  task automatic reg_expect_unmapped(logic [11:0] address);
    logic [31:0] data;
    logic        error;
    apb.read(address, data, error);
    if (!error || data != 0)
      $fatal(1, "read of unmapped 0x%03h: pslverr %0d data 0x%08h", address, error, data);
    apb.write(address, 32'hFFFF_FFFF, 4'hF, error);
    if (!error) $fatal(1, "write to unmapped 0x%03h completed without pslverr", address);
  endtask

  task automatic snapshot();
    reg_write(REG_CNT_SNAPSHOT, 32'h1);
  endtask

  task automatic read_counter(cnt_index_e index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(REG_CNT_BASE + 12'(8 * int'(index)), low);
    reg_read(REG_CNT_BASE + 12'(8 * int'(index) + 4), high);
    value = {high, low};
  endtask

  task automatic expect_counter(cnt_index_e index, longint unsigned expected);
    longint unsigned value;
    read_counter(index, value);
    if (value != expected)
      $fatal(1, "counter %s reads %0d, expected %0d", index.name(), value, expected);
  endtask

  function automatic logic [31:0] apply_strobe(logic [31:0] old, logic [31:0] data,
                                               logic [3:0] strobe);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function automatic bit hd_cfg_valid(logic [31:0] cfg);
    mode_t mode;
    mode = mode_t'(cfg[5:0]);
    return mode.code == CODE_HD && mode_valid(mode);
  endfunction

  function automatic logic [31:0] tx_cfg_value(mode_t mode, bit prbs);
    logic [5:0] mode_bits;
    mode_bits = mode;
    return {23'h0, prbs, 2'b00, mode_bits};
  endfunction

  // SEGMENTS
  task automatic start_segment(string reason, logic [31:0] cfg, logic [31:0] user);
    if (segment_open && (client.segment_accepted != 0 || line.segment_moved != 0)) begin
      close_segment();
      segment++;
    end
    segment_dir = (segment == 0) ? dump_dir : $sformatf("%s/seg%0d", dump_dir, segment);
    void'($system({"mkdir -p ", segment_dir}));
    client.open_dump({segment_dir, "/tx_client.hex"});
    line.open_dump({segment_dir, "/tx_line.hex"});
    monitor.restart(segment);
    segment_start      = reason;
    segment_commits    = "";
    segment_start_edge = now();
    segment_cfg        = cfg;
    segment_user       = user;
    segment_open       = 1'b1;
  endtask

  task automatic close_segment();
    string keys;
    keys = {
      $sformatf("test=%s\n", test_name),
      $sformatf("seed=%0d\n", seed),
      $sformatf("engines=%0d\n", ENGINES),
      $sformatf("segment=%0d\n", segment),
      $sformatf("start=%s\n", segment_start),
      $sformatf("mode=0x%02h\n", segment_cfg[5:0]),
      $sformatf("prbs=%0d\n", segment_cfg[8]),
      $sformatf("user=0x%08h\n", segment_user),
      $sformatf("commits=%s\n", segment_commits),
      $sformatf("cycles=%0d\n", now() - segment_start_edge),
      $sformatf("client_words=%0d\n", client.segment_accepted),
      $sformatf("line_words=%0d\n", line.segment_moved),
      $sformatf("frames=%0d\n", monitor.segment_frames)
    };
    segment_keys.push_back(keys);
    client.close_dump();
    line.close_dump();
    segment_open = 1'b0;
  endtask

  task automatic write_test_files();
    int    fd;
    string path;
    if (segment_open) close_segment();
    foreach (segment_keys[i]) begin
      path = (i == 0) ? {dump_dir, "/test.txt"} : $sformatf("%s/seg%0d/test.txt", dump_dir, i);
      fd   = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot write %s", path);
      $fwrite(fd, "%s", segment_keys[i]);
      if (i == 0) begin
        $fwrite(fd, "segments=%0d\n", segment_keys.size());
        $fwrite(fd, "cycles_total=%0d\n", now());
        foreach (results[j]) $fwrite(fd, "%s\n", results[j]);
      end
      $fclose(fd);
    end
  endtask

  function automatic void result(string key, string value);
    results.push_back({key, "=", value});
  endfunction

  // RESETS
  // The first APB transfer after the release has its setup phase in the first cycle in which
  // i_rst_n is high.
  task automatic apply_reset(int cycles);
    logic [31:0] data;
    logic        error;
    i_rst_n <= 1'b0;
    ctrl_value = '0;
    tx_held <= 1'b0;
    rx_held <= 1'b0;
    tx_cfg_shadow  = TX_CFG_RESET;
    tx_user_shadow = '0;
    repeat (cycles) @(posedge i_clk);
    if (tx_samples.size() != 0)
      $fatal(1, "%0d transmit status samples were left unchecked at a reset", tx_samples.size());
    start_segment("reset", TX_CFG_RESET, 32'h0);
    client.clear_counts();
    line.underruns = 0;
    tx_frames_base = 0;
    i_rst_n <= 1'b1;
    apb.read(REG_ID, data, error);
    if (error || data != ID_HD)
      $fatal(1, "first APB read after reset: ID 0x%08h pslverr %0d", data, error);
  endtask

  // Every frame that put a bit on the line counts, the one cut by the reset included. The count
  // is frozen while the transmit path is held, so it is the base of the next segment.
  task automatic tx_hold();
    longint unsigned frames;
    int              started;
    reg_write(REG_CTRL, ctrl_value | 32'h1);
    snapshot();
    read_counter(CNT_TX_FRAMES, frames);
    started = monitor.started_before(64'h7FFF_FFFF_FFFF_FFFF);
    if (frames < tx_frames_base + longint'(started))
      $fatal(
          1,
          "CNT_TX_FRAMES %0d at the soft reset, %0d before the segment and %0d frames started on the line",
          frames,
          tx_frames_base,
          started
      );
    check_tx_samples(1'b1);
    foreach (tx_samples[i])
      if (tx_samples[i].frames > frames)
        $fatal(1, "CNT_TX_FRAMES went from %0d down to %0d", tx_samples[i].frames, frames);
    tx_samples.delete();
    tx_frames_base = frames;
  endtask

  // The transfer that follows the release is in the first cycle after the soft reset ends.
  task automatic tx_release(logic [31:0] cfg, logic [31:0] user);
    logic [31:0] active;
    start_segment("tx_srst", cfg, user);
    reg_write(REG_CTRL, ctrl_value & ~32'h1);
    reg_read(REG_TX_ACTIVE, active);
    if (active != cfg) $fatal(1, "TX_ACTIVE 0x%08h after soft reset, expected 0x%08h", active, cfg);
  endtask

  task automatic tx_commit(mode_t mode, bit prbs, logic [31:0] user);
    reg_write(REG_TX_CFG, tx_cfg_value(mode, prbs));
    reg_write(REG_TX_OH_USER, user);
    reg_write(REG_TX_COMMIT, 32'h1);
  endtask

  // Configure while the transmit path is in soft reset, so the new set applies at once.
  task automatic tx_configure(mode_t mode, bit prbs, logic [31:0] user);
    ready_mode_e ready;
    ready = line.mode;
    line.mode = READY_HOLD;
    wait_cycles(2);
    tx_hold();
    tx_commit(mode, prbs, user);
    wait_cycles(2);
    reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_TX_COMMIT_PENDING);
    reg_expect(REG_TX_ACTIVE, tx_cfg_value(mode, prbs));
    tx_release(tx_cfg_value(mode, prbs), user);
    line.mode = ready;
  endtask

  // TRANSMIT STATUS SAMPLES
  // STATUS.TX_MODE and CNT_TX_FRAMES both change at the frame builder's frame start, which the
  // ports do not show. A sample whose two snapshots agree saw no frame start in between, so its
  // TX_MODE must be the mode of the frame that the count names.
  task automatic sample_tx_status();
    tx_sample_t             sample;
    longint unsigned        again;
    logic            [31:0] status;
    for (int attempt = 0; attempt < 4; attempt++) begin
      snapshot();
      sample.snapshot_edge = now();
      read_counter(CNT_TX_FRAMES, sample.frames);
      reg_read(REG_STATUS, status);
      sample.status_edge = now();
      sample.mode        = status[STATUS_TX_MODE_LSB+:6];
      snapshot();
      read_counter(CNT_TX_FRAMES, again);
      if (again == sample.frames) begin
        tx_samples.push_back(sample);
        return;
      end
    end
    $fatal(1, "CNT_TX_FRAMES changed during four status samples in a row");
  endtask

  // Called once the frames named by the samples have reached the line, or at a soft reset.
  task automatic check_tx_samples(bit cut);
    int          base;
    int          visible;
    longint      named;
    int          started;
    int          position;
    frame_info_t frame;
    base    = monitor.segment_first;
    visible = monitor.frames.size() - base;
    foreach (tx_samples[i]) begin
      if (tx_samples[i].frames < tx_frames_base)
        $fatal(
            1,
            "CNT_TX_FRAMES %0d at edge %0d, below %0d at the segment start",
            tx_samples[i].frames,
            tx_samples[i].snapshot_edge,
            tx_frames_base
        );
      named   = longint'(tx_samples[i].frames - tx_frames_base);
      started = monitor.started_before(tx_samples[i].snapshot_edge);
      if (named < longint'(started))
        $fatal(
            1,
            "CNT_TX_FRAMES %0d at edge %0d, but %0d frames of the segment had started on the line",
            tx_samples[i].frames,
            tx_samples[i].snapshot_edge,
            started
        );
      if (named == 0) continue;
      if (named > longint'(visible))
        $fatal(
            1,
            "CNT_TX_FRAMES %0d at edge %0d names frame %0d of the segment, %0d reached the line%s",
            tx_samples[i].frames,
            tx_samples[i].snapshot_edge,
            named - 1,
            visible,
            cut ? " before the soft reset" : ""
        );
      position = base + int'(named) - 1;
      frame    = monitor.frames[position];
      if (tx_samples[i].mode != frame.mode)
        $fatal(
            1,
            "STATUS.TX_MODE 0x%02h at edge %0d, frame %0d being sent (mfi %0d) has mode 0x%02h",
            tx_samples[i].mode,
            tx_samples[i].status_edge,
            named - 1,
            frame.mfi,
            frame.mode
        );
      tx_samples_checked++;
    end
    tx_samples.delete();
  endtask

  // FRAME WAITS
  task automatic wait_segment_frames(int frames, bit sample = 1'b0);
    while (monitor.segment_frames < frames) begin
      if (sample) sample_tx_status();
      else @(posedge i_clk);
    end
  endtask

  task automatic wait_mode_frames(mode_t mode, int frames, bit sample = 1'b0);
    while (monitor.frames_in_mode(
        mode
    ) < frames) begin
      if (sample) sample_tx_status();
      else @(posedge i_clk);
    end
  endtask

  function automatic int segment_first_frame();
    for (int i = monitor.frames.size() - 1; i >= 0; i--) begin
      if (monitor.frames[i].segment != segment) return i + 1;
    end
    return 0;
  endfunction

  // TRANSMIT END CHECKS
  // A last status sample is taken with the line running, and the line runs on until the frame
  // it names has been seen. Then the line is held before the snapshot, so the counts are final.
  task automatic finish_tx();
    longint unsigned        frames;
    logic            [31:0] irq;
    longint                 deadline;
    longint                 named;
    client.enable = 1'b0;
    while (client.pending) @(posedge i_clk);
    wait_cycles(4);
    sample_tx_status();
    named    = longint'(tx_samples[$].frames - tx_frames_base);
    deadline = now() + frames_to_cycles(3.0, MODE_RESET) + DRAIN_MARGIN;
    while (longint'(monitor.segment_frames) < named) begin
      if (now() > deadline)
        $fatal(
            1,
            "CNT_TX_FRAMES %0d names frame %0d of the segment, %0d reached the line",
            tx_samples[$].frames,
            named - 1,
            monitor.segment_frames
        );
      @(posedge i_clk);
    end
    check_tx_samples(1'b0);
    line.mode = READY_HOLD;
    wait_cycles(8);
    snapshot();
    expect_counter(CNT_TX_WORDS, longint'(client.accepted));
    expect_counter(CNT_TX_UNDERRUN, longint'(line.underruns));
    read_counter(CNT_TX_FRAMES, frames);
    if (frames < tx_frames_base + longint'(monitor.started_before(64'h7FFF_FFFF_FFFF_FFFF)))
      $fatal(
          1,
          "CNT_TX_FRAMES %0d, %0d before the segment and %0d frames started on the line",
          frames,
          tx_frames_base,
          monitor.started_before(
              64'h7FFF_FFFF_FFFF_FFFF
          )
      );
    reg_read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_TX_UNDERRUN] != (line.underruns != 0))
      $fatal(
          1,
          "IRQ_STATUS.TX_UNDERRUN %0d after %0d underrun cycles",
          irq[IRQ_TX_UNDERRUN],
          line.underruns
      );
    $display("%s: %0d client words, %0d line words, %0d frames, %0d underrun cycles", test_name,
             client.accepted, line.moved, monitor.frames_total, line.underruns);
    result("client_words", $sformatf("%0d", client.accepted));
    result("underrun_cycles", $sformatf("%0d", line.underruns));
    result("tready_low_cycles", $sformatf("%0d", client.ready_low_cycles));
    result("tx_status_samples", $sformatf("%0d", tx_samples_checked));
  endtask

  // RESET VALUES
  task automatic check_reset_values();
    reg_expect(REG_ID, ID_HD);
    reg_expect(REG_CTRL, 32'h0);
    reg_expect(REG_STATUS, 32'h0008_0000, ~STATUS_RX_MODE_MASK);
    reg_expect(REG_IRQ_STATUS, 32'h0);
    reg_expect(REG_IRQ_ENABLE, 32'h0);
    reg_expect(REG_TX_CFG, TX_CFG_RESET);
    reg_expect(REG_TX_OH_USER, 32'h0);
    reg_expect(REG_TX_COMMIT, 32'h0);
    reg_expect(REG_TX_ACTIVE, TX_CFG_RESET);
    reg_expect(REG_RX_CFG, RX_CFG_RESET);
    reg_expect(REG_RX_PASSES, RX_PASSES_RESET);
    reg_expect(REG_RX_COMMIT, 32'h0);
    reg_expect(REG_RX_ACTIVE, RX_CFG_RESET);
    reg_expect(REG_RX_PASSES_ACTIVE, RX_PASSES_RESET);
    reg_expect(REG_RX_OH_USER, 32'h0);
    reg_expect(REG_RX_OH_STATUS, 32'h0);
    reg_expect(REG_LATENCY, 32'h0);
    reg_expect(REG_CNT_SNAPSHOT, 32'h0);
    for (int i = 0; i < 2 * CNT_NUM; i++) reg_expect(REG_CNT_BASE + 12'(4 * i), 32'h0);
  endtask

  // TEST: TX_MODES
  task automatic test_tx_modes();
    mode_t order[$];
    int    drains;
    order.push_back(MODE_RESET);
    for (int i = 0; i < 15; i++) if (hd_mode(i) != MODE_RESET) order.push_back(hd_mode(i));

    client.mode   = SOURCE_SATURATE;
    client.enable = 1'b1;
    line.mode     = READY_ALWAYS;
    wait_mode_frames(order[0], 3, 1'b1);
    foreach (order[i]) begin
      if (i == 0) continue;
      tx_commit(order[i], 1'b0, 32'hA000_0000 | i);
      wait_mode_frames(order[i], 3, 1'b1);
      $display("tx_modes: mode %s after %0d cycles", mode_name(order[i]), now());
    end

    // user field of every normal frame in the mode it was committed with
    drains = 0;
    foreach (monitor.frames[f]) begin
      if (monitor.frames[f].drain == DRAIN_W'(DRAIN_FRAMES)) drains++;
      if (monitor.frames[f].drain != 0) continue;
      foreach (order[i]) begin
        if (i != 0 && monitor.frames[f].mode == order[i] &&
            monitor.frames[f].user != (32'hA000_0000 | i))
          $fatal(
              1, "frame %0d in mode 0x%02h carries user 0x%08h", f, order[i], monitor.frames[f].user
          );
      end
    end
    if (drains != order.size() - 1)
      $fatal(1, "%0d drains for %0d mode changes", drains, order.size() - 1);
    result("modes", $sformatf("%0d", order.size()));
    finish_tx();
  endtask

  // TEST: TX_RATE
  task automatic test_tx_rate();
    localparam int FIRST = 5;
    localparam int FRAMES = 20;
    int     base;
    longint carried;
    longint offered;
    longint cycles;
    longint level;
    longint level_max;
    longint taken;
    real    offered_gbps;
    real    carried_gbps;

    tx_configure(test_mode, 1'b0, 32'h0);
    line.mode     = READY_ALWAYS;
    client.mode   = SOURCE_RATE;
    client.enable = 1'b1;
    wait_segment_frames(FIRST + FRAMES + 1);

    base    = segment_first_frame();
    carried = 0;
    for (int i = FIRST; i < FIRST + FRAMES; i++) carried += longint'(monitor.frames[base+i].count);
    cycles = monitor.frames[base+FIRST+FRAMES].cycle - monitor.frames[base+FIRST].cycle;
    offered = client.accepted_between(monitor.frames[base+FIRST].cycle,
                                      monitor.frames[base+FIRST+FRAMES].cycle);
    offered_gbps = real'(offered) * CLIENT_W * CLOCK_HZ / real'(cycles) / 1.0e9;
    carried_gbps = real'(carried) * CLIENT_W * CLOCK_HZ / real'(cycles) / 1.0e9;

    // upper bound of the ingress level: words taken minus words of frames already seen
    level_max = 0;
    taken = 0;
    for (int i = 0; i <= FIRST + FRAMES; i++) begin
      level = client.accepted_between(0, monitor.frames[base+i].cycle + 1) - taken;
      if (level > level_max) level_max = level;
      taken += longint'(monitor.frames[base+i].count);
    end

    $display("tx_rate %s: %0d frames in %0d cycles, offered %0.2f Gb/s, carried %0.2f Gb/s",
             mode_name(test_mode), FRAMES, cycles, offered_gbps, carried_gbps);
    $display("tx_rate %s: tready low %0d cycles after start, ingress level at most %0d words",
             mode_name(test_mode), client.ready_low_cycles, level_max);
    result("offered_gbps", $sformatf("%0.3f", offered_gbps));
    result("carried_gbps", $sformatf("%0.3f", carried_gbps));
    result("level_max", $sformatf("%0d", level_max));

    if (client.ready_low_cycles != 0)
      $fatal(1, "tready fell for %0d cycles at 400 Gb/s", client.ready_low_cycles);
    if (offered * client.rate_word < cycles * client.rate_step - longint'(client.rate_word) ||
        offered * client.rate_word > cycles * client.rate_step + longint'(client.rate_word))
      $fatal(1, "client offered %0d words in %0d cycles", offered, cycles);
    if (line.underruns != 0) $fatal(1, "%0d line underrun cycles", line.underruns);
    finish_tx();
  endtask

  // TEST: TX_STALL
  task automatic test_tx_stall();
    localparam longint STALL_CYCLES = 500;
    int base;
    int full_frames;
    tx_configure(test_mode, 1'b0, 32'h0);
    line.mode     = READY_ALWAYS;
    client.mode   = SOURCE_RATE;
    client.enable = 1'b1;
    wait_segment_frames(5);
    line.stall(STALL_CYCLES);
    wait_cycles(int'(STALL_CYCLES));
    wait_segment_frames(monitor.segment_frames + 12);

    base = segment_first_frame();
    full_frames = 0;
    for (int i = base; i < monitor.frames.size(); i++)
      if (monitor.frames[i].count == int'(mode_count_max(test_mode))) full_frames++;
    $display("tx_stall %s: %0d frames at C_max, tready low %0d cycles, longest %0d", mode_name(
             test_mode), full_frames, client.ready_low_cycles, client.ready_low_run_max);
    result("frames_at_count_max", $sformatf("%0d", full_frames));
    if (line.underruns != 0) $fatal(1, "%0d line underrun cycles", line.underruns);
    finish_tx();
  endtask

  // TEST: TX_SRST
  task automatic test_tx_srst();
    mode_t              next_mode;
    logic        [31:0] next_cfg;
    logic        [31:0] next_user;
    logic               first_valid;
    logic               first_ready;
    int                 base;
    frame_info_t        first_frame;

    next_mode = hd_mode(1);
    next_cfg  = tx_cfg_value(next_mode, 1'b0);
    next_user = 32'hC0DE_0001;
    tx_configure(test_mode, 1'b0, 32'h0);
    line.mode     = READY_ALWAYS;
    client.mode   = SOURCE_RATE;
    client.enable = 1'b1;
    wait_segment_frames(4, 1'b1);
    wait_cycles(int'(frame_cycles(test_mode) / 2.0));

    // commit still pending when the soft reset hits, so it must apply at once
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED);
    tx_commit(next_mode, 1'b0, next_user);
    tx_hold();
    wait_cycles(16);
    if (o_tx_tready || o_tx_line_valid) $fatal(1, "transmit port active in soft reset");
    reg_expect(REG_TX_ACTIVE, next_cfg);
    reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_TX_COMMIT_PENDING | 32'h1 << STATUS_TX_DRAIN);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED, 32'h1 << IRQ_TX_CFG_APPLIED);

    start_segment("tx_srst", next_cfg, next_user);
    reg_write(REG_CTRL, ctrl_value & ~32'h1);
    fork
      reg_expect(REG_TX_ACTIVE, next_cfg);
      begin
        @(posedge i_clk);
        first_valid = i_tx_tvalid;
        first_ready = o_tx_tready;
      end
    join
    $display("tx_srst: first cycle after the soft reset: tvalid %0d tready %0d", first_valid,
             first_ready);
    result("first_cycle_tready", $sformatf("%0d", first_ready));
    if (!first_valid) $fatal(1, "no client beat offered in the first cycle after the soft reset");

    wait_segment_frames(6, 1'b1);
    base = segment_first_frame();
    first_frame = monitor.frames[base];
    if (first_frame.mode != next_mode || first_frame.user != next_user)
      $fatal(
          1,
          "first frame after the soft reset: mode 0x%02h user 0x%08h",
          first_frame.mode,
          first_frame.user
      );
    finish_tx();
  endtask

  // TEST: TX_BACKPRESSURE
  task automatic test_tx_backpressure();
    localparam int READY_DUTY = 97;
    mode_t         modes          [3];
    int            expected_drain;
    int            step;
    int            normal_b;
    longint        bound;
    logic   [31:0] status;

    modes[0]           = MODE_RESET;
    modes[1]           = hd_mode(10);  // m = 256, t = 4
    modes[2]           = hd_mode(7);  // m = 384, t = 3
    line.mode          = READY_RANDOM;
    line.duty_percent  = READY_DUTY;
    client.mode        = SOURCE_RANDOM;
    client.gap_percent = 8;
    client.enable      = 1'b1;
    wait_segment_frames(4);

    tx_commit(modes[1], 1'b0, 32'hB000_0001);
    while (!(monitor.have_last && monitor.last_frame.drain != 0)) @(posedge i_clk);
    tx_commit(modes[2], 1'b0, 32'hB000_0002);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_TX_COMMIT_PENDING] || !status[STATUS_TX_DRAIN])
      $fatal(1, "STATUS 0x%08h during the drain, expected a pending commit", status);
    reg_expect(REG_TX_COMMIT, 32'h1);
    wait_mode_frames(modes[2], 3, 1'b1);

    // old mode, drain toward b, one frame of b, drain toward c, then c
    step = 0;
    normal_b = 0;
    expected_drain = DRAIN_FRAMES;
    foreach (monitor.frames[i]) begin
      case (step)
        0: if (monitor.frames[i].drain != 0) step = 1;
        2: begin
          if (monitor.frames[i].drain == 0) normal_b++;
          else step = 3;
        end
        default: ;
      endcase
      if (step == 1 || step == 3) begin
        if (monitor.frames[i].drain != DRAIN_W'(expected_drain) ||
            monitor.frames[i].next_mode != modes[(step+1)/2])
          $fatal(
              1,
              "frame %0d: drain %0d toward mode 0x%02h",
              i,
              monitor.frames[i].drain,
              monitor.frames[i].next_mode
          );
        expected_drain--;
        if (expected_drain == 0) begin
          step++;
          expected_drain = DRAIN_FRAMES;
        end
      end
    end
    if (step != 4 || normal_b != 1)
      $fatal(
          1,
          "mode change sequence ended in step %0d with %0d frames in the middle mode",
          step,
          normal_b
      );

    bound = longint'((8.0 * frame_cycles(modes[0]) + frame_cycles(modes[1])) * 100.0 / READY_DUTY) +
        DRAIN_MARGIN;
    $display("tx_backpressure: tready low %0d cycles, longest %0d (bound %0d)",
             client.ready_low_cycles, client.ready_low_run_max, bound);
    result("tready_low_longest", $sformatf("%0d", client.ready_low_run_max));
    if (client.ready_low_cycles == 0) $fatal(1, "tready never fell during the drains");
    if (client.ready_low_run_max > bound)
      $fatal(1, "client held for %0d cycles, more than %0d", client.ready_low_run_max, bound);
    if (line.underruns != 0) $fatal(1, "%0d line underrun cycles", line.underruns);
    finish_tx();
  endtask

  // TEST: TX_PRBS
  task automatic test_tx_prbs();
    localparam longint WAITING_WORDS = 64;
    int     base;
    longint carried;
    int     prbs_frames;
    tx_configure(test_mode, 1'b1, 32'h0);
    line.mode         = READY_ALWAYS;
    client.mode       = SOURCE_SATURATE;
    client.word_limit = WAITING_WORDS;
    client.enable     = 1'b1;
    wait_segment_frames(5);
    if (client.accepted != WAITING_WORDS)
      $fatal(1, "%0d of %0d client words taken while PRBS runs", client.accepted, WAITING_WORDS);

    tx_commit(test_mode, 1'b0, 32'h0);
    while (monitor.last_frame.prbs) @(posedge i_clk);
    wait_segment_frames(monitor.segment_frames + 3);

    base    = segment_first_frame();
    carried = 0;
    prbs_frames = 0;
    for (int i = base; i < monitor.frames.size(); i++) begin
      if (monitor.frames[i].drain != 0) $fatal(1, "frame %0d: drain after a PRBS change", i);
      if (!monitor.frames[i].prbs) carried += longint'(monitor.frames[i].count);
      else if (carried != 0) $fatal(1, "frame %0d: PRBS again after client frames", i);
      else prbs_frames++;
    end
    $display("tx_prbs: %0d PRBS frames, %0d client words carried afterwards", prbs_frames, carried);
    if (carried != WAITING_WORDS)
      $fatal(1, "%0d client words carried after PRBS, expected %0d", carried, WAITING_WORDS);
    finish_tx();
  endtask

  // TEST: REGS_RESET
  task automatic test_regs_reset();
    longint unsigned frames;
    longint unsigned words;
    logic [11:0] unmapped[10] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h04C,
        12'h054,
        12'h05C,
        12'h064,
        12'h0FC,
        12'h180,
        12'hFFC
    };
    line.mode = READY_ALWAYS;
    check_reset_values();
    foreach (unmapped[i]) reg_expect_unmapped(unmapped[i]);
    check_reset_values();

    // byte strobes and reserved bits
    reg_write(REG_TX_OH_USER, 32'hAABB_CCDD, 4'b0101);
    reg_expect(REG_TX_OH_USER, 32'h00BB_00DD);
    reg_write(REG_TX_OH_USER, 32'h1122_3344, 4'b1010);
    reg_expect(REG_TX_OH_USER, 32'h11BB_33DD);
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_ENABLE, IRQ_MASK);
    reg_write(REG_TX_CFG, 32'hFFFF_FFFF, 4'b0001);
    reg_expect(REG_TX_CFG, 32'h0000_003F);
    reg_write(REG_RX_CFG, 32'hFFFF_FFFF);
    reg_expect(REG_RX_CFG, RX_CFG_MASK);
    reg_write(REG_RX_PASSES, 32'hFFFF_FFFF);
    reg_expect(REG_RX_PASSES, RX_PASSES_MASK);

    // rejected commits leave the active sets and raise the interrupt
    reg_write(REG_TX_COMMIT, 32'h1);
    wait_cycles(2);
    reg_expect(REG_TX_COMMIT, 32'h0);
    reg_expect(REG_TX_ACTIVE, TX_CFG_RESET);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_REJECTED);
    if (!o_irq) $fatal(1, "o_irq low with TX_CFG_REJECTED enabled");
    reg_write(REG_RX_PASSES, 32'h0004_3320);
    reg_write(REG_RX_CFG, RX_CFG_RESET);
    reg_write(REG_RX_COMMIT, 32'h1);
    wait_cycles(2);
    reg_expect(REG_RX_COMMIT, 32'h0);
    reg_expect(REG_RX_PASSES_ACTIVE, RX_PASSES_RESET);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_REJECTED | 32'h1 << IRQ_RX_CFG_REJECTED);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_REJECTED);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_REJECTED);
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    reg_expect(REG_IRQ_STATUS, 32'h0);
    wait_cycles(1);
    if (o_irq) $fatal(1, "o_irq high with IRQ_STATUS clear");

    // non-reset values everywhere, traffic, then i_rst_n in mid-frame
    reg_write(REG_TX_OH_USER, 32'h1234_5678);
    tx_commit(MODE_RESET, 1'b1, 32'h1234_5678);
    reg_write(REG_RX_CFG, 32'h0000_5108);
    reg_write(REG_RX_PASSES, 32'h0001_1111);
    reg_write(REG_IRQ_ENABLE, 32'h0000_0FFF);
    client.mode   = SOURCE_SATURATE;
    client.enable = 1'b1;
    wait_segment_frames(3);
    snapshot();
    expect_counter(CNT_TX_UNDERRUN, 0);
    read_counter(CNT_TX_FRAMES, frames);
    read_counter(CNT_TX_WORDS, words);
    if (frames < 3 || words == 0)
      $fatal(1, "snapshot before the reset: %0d frames, %0d words", frames, words);
    wait_cycles(int'(frame_cycles(MODE_RESET) / 3.0));
    apply_reset(RESET_CYCLES);
    check_reset_values();
    wait_segment_frames(2);
    finish_tx();
  endtask

  // RECEIVE HELPERS
  task automatic wait_rx_sync(mode_t mode, longint limit);
    logic   [31:0] status;
    longint        deadline;
    deadline = now() + limit;
    forever begin
      reg_read(REG_STATUS, status);
      if (status[STATUS_RX_STATE_LSB+:2] == ALIGN_SYNC && status[STATUS_RX_MODE_VALID] &&
          status[STATUS_RX_MODE_LSB+:6] == 6'(mode))
        break;
      if (now() > deadline)
        $fatal(
            1,
            "receiver not in sync in mode 0x%02h after %0d cycles (STATUS 0x%08h)",
            mode,
            limit,
            status
        );
      wait_cycles(8);
    end
  endtask

  function automatic longint frames_to_cycles(real frames, mode_t mode);
    return longint'($ceil(frames * frame_cycles(mode)));
  endfunction

  task automatic rx_start_loopback(int rotation, int offset, real error_rate);
    receiver.source     = RX_LOOPBACK;
    receiver.rotation   = rotation;
    receiver.error_rate = error_rate;
    receiver.restart(offset);
  endtask

  longint rx_first_index = 0;  // index of the first client word of a loopback test

  // Error-free or noisy loopback from the configured mode, with the scoreboard on and the client
  // at 400 Gb/s once the receiver is in sync.
  task automatic rx_loopback_start(int rotation, int offset, real error_rate);
    tx_configure(test_mode, 1'b0, 32'h0);
    rx_start_loopback(rotation, offset, error_rate);
    line.mode = READY_ALWAYS;
    wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
    sink.check     = SINK_LOOPBACK;
    client.mode    = SOURCE_RATE;
    rx_first_index = client.offered;
    client.enable  = 1'b1;
  endtask

  // Stops the client and waits until every word taken has come out of the receiver.
  task automatic rx_wait_delivered();
    logic   [31:0] active;
    longint        deadline;
    client.enable = 1'b0;
    while (client.pending) @(posedge i_clk);
    reg_read(REG_RX_ACTIVE, active);
    deadline = now() + frames_to_cycles(real'(active[3:0]) + 2.0, test_mode) + 1024;
    while (sink.expected_word.size() != 0) begin
      if (now() > deadline)
        $fatal(1, "%0d of %0d client words arrived", sink.compared, client.accepted);
      @(posedge i_clk);
    end
  endtask

  // TEST: RX_LOOPBACK
  // Words must come out in order, none lost or duplicated. Optional channel errors and one bit
  // slip. Across a slip the words of lost frames are skipped and words marked with tuser are not
  // compared.
  task automatic test_rx_loopback(int rotation, int offset, real error_rate, int slip_frames,
                                  int slip_bits);
    logic            [31:0] status;
    longint unsigned        lof;
    longint unsigned        uncorrectable;
    longint unsigned        corrected_ones;
    longint unsigned        corrected_zeros;
    string                  name;
    int                     frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 30;
    rx_loopback_start(rotation, offset, error_rate);
    if (rx_dump.model_only) sink.check = SINK_NONE;
    sink.allow_loss = slip_bits != 0;
    if (slip_bits != 0) begin
      receiver.slip_bits  = slip_bits;
      receiver.slip_cycle = receiver.cycle + frames_to_cycles(real'(slip_frames), test_mode);
    end
    wait_segment_frames(monitor.segment_frames + frames);
    rx_wait_delivered();
    if (rx_dump.model_only) wait_segment_frames(monitor.segment_frames + WINDOW_MAX + 2);

    snapshot();
    expect_counter(CNT_RX_WORDS, longint'(sink.received));
    read_counter(CNT_LOF, lof);
    read_counter(CNT_UNCORR, uncorrectable);
    read_counter(CNT_CORR_ONES, corrected_ones);
    read_counter(CNT_CORR_ZEROS, corrected_zeros);
    if (slip_bits != 0) begin
      if (lof != 1) $fatal(1, "%0d losses of frame for one slip", lof);
    end else if (!rx_dump.model_only) begin
      if (lof != 0 || uncorrectable != 0 || sink.user_words != 0)
        $fatal(
            1,
            "%0d losses, %0d uncorrectable blocks, %0d tuser words",
            lof,
            uncorrectable,
            sink.user_words
        );
      expect_counter(CNT_HDR_ERR, 0);
      expect_counter(CNT_LOM, 0);
      expect_counter(CNT_BIP_ERR, 0);
    end
    if (error_rate == 0.0 && corrected_ones + corrected_zeros != 0)
      $fatal(1, "%0d corrections on an error-free line", corrected_ones + corrected_zeros);
    if (!rx_dump.model_only && corrected_ones + corrected_zeros > longint'(receiver.errors_injected))
      $fatal(
          1,
          "%0d corrections for %0d channel errors",
          corrected_ones + corrected_zeros,
          receiver.errors_injected
      );

    reg_read(REG_STATUS, status);
    if (status[STATUS_RX_ROTATION_LSB+:2] != 2'(rotation))
      $fatal(1, "STATUS.RX_ROTATION %0d, channel rotation %0d", status[3:2], rotation);
    name = mode_name(test_mode);
    $display("rx_loopback %s: %0d words compared, %0d skipped, %0d with tuser", name,
             sink.compared, sink.skipped, sink.user_words);
    $display("rx_loopback %s: %0d channel errors, %0d corrected ones, %0d corrected zeros", name,
             receiver.errors_injected, corrected_ones, corrected_zeros);
    result("rx_words", $sformatf("%0d", sink.compared));
    result("rx_words_skipped", $sformatf("%0d", sink.skipped));
    finish_tx();
  endtask

  // TEST: RX_LATENCY
  // Each frame with payload gives one sample, from the edge that takes the word holding a line
  // bit of the frame to the edge of the frame's first client word. The first word sits in the
  // first data slot, which moves with the payload count, so the fixed-latency rule compares
  // frames whose first data slot is the same. LATENCY counts from the first bit of the block,
  // which is frame bit 128, and is read shortly after each first word.
  function automatic int first_data_slot(int count, int slots);
    for (int j = 0; j < slots; j++) if ((j + 1) * count / slots > j * count / slots) return j;
    return -1;
  endfunction

  function automatic longint rx_taken_edge(longint tx_bit);
    longint rx_bit;
    rx_bit = tx_bit - receiver.restart_tx_bits + longint'(receiver.restart_prepend);
    return (rx_bit >= 0) ? receiver.word_taken_edge(rx_bit / LINE_BITS) : -1;
  endfunction

  task automatic test_rx_latency();
    localparam int FRAMES = 24;
    logic        [31:0] active;
    logic        [31:0] latency_register;
    frame_info_t        frame;
    int                 index;
    int                 samples;
    int                 slot;
    longint             word_index;
    longint             frame_edge;
    longint             block_edge;
    longint             arrival;
    longint             deadline;
    longint             bound;
    longint             latency;
    longint             block_latency;
    longint             by_slot          [int];
    int                 sample_mfi       [$];
    int                 sample_slot      [$];
    longint             sample_latency   [$];
    longint             sample_block     [$];
    longint             sample_register  [$];
    string              name;

    name = mode_name(test_mode);
    rx_loopback_start(0, 0, 0.0);
    reg_read(REG_RX_ACTIVE, active);
    bound = longint'($floor(real'(active[3:0] + 1) * frame_cycles(test_mode))) +
        longint'(LATENCY_MARGIN);
    word_index = rx_first_index;
    index = segment_first_frame();
    samples = 0;

    while (samples < FRAMES) begin
      deadline = now() + frames_to_cycles(2.0, test_mode);
      while (index >= monitor.frames.size()) begin
        if (now() > deadline) $fatal(1, "no transmit frame for two frame periods");
        @(posedge i_clk);
      end
      frame = monitor.frames[index];
      index++;
      if (frame.count == 0) continue;

      while (rx_taken_edge(frame.start_bit + longint'(HDR_W)) < 0) @(posedge i_clk);
      frame_edge = rx_taken_edge(frame.start_bit);
      block_edge = rx_taken_edge(frame.start_bit + longint'(HDR_W));
      while (sink.arrival_edge(
          word_index
      ) < 0) begin
        if (now() > frame_edge + bound + 1)
          $fatal(
              1,
              "frame mfi %0d: no client word %0d cycles after its frame start, (W+1) T + %0d",
              frame.mfi,
              now() - frame_edge,
              LATENCY_MARGIN
          );
        @(posedge i_clk);
      end
      arrival       = sink.arrival_edge(word_index);
      latency       = arrival - frame_edge;
      block_latency = arrival - block_edge;
      if (latency > bound)
        $fatal(
            1, "frame mfi %0d: latency %0d above (W+1) T + %0d", frame.mfi, latency, LATENCY_MARGIN
        );
      wait_cycles(8);
      reg_read(REG_LATENCY, latency_register);
      slot = first_data_slot(frame.count, int'(mode_slots(frame.mode)));
      $display("rx_latency %s: frame mfi %0d: first slot %0d, latency %0d, block %0d, LATENCY %0d",
               name, frame.mfi, slot, latency, block_latency, latency_register[15:0]);
      sample_mfi.push_back(int'(frame.mfi));
      sample_slot.push_back(slot);
      sample_latency.push_back(latency);
      sample_block.push_back(block_latency);
      sample_register.push_back(longint'(latency_register[15:0]));
      samples++;
      word_index += longint'(frame.count);
    end

    // fixed latency first, because the register can only match a fixed value
    foreach (sample_latency[i]) begin
      if (by_slot.exists(sample_slot[i]) && by_slot[sample_slot[i]] != sample_latency[i])
        $fatal(
            1,
            "frame mfi %0d: latency %0d, earlier frames with data from slot %0d had %0d",
            sample_mfi[i],
            sample_latency[i],
            sample_slot[i],
            by_slot[sample_slot[i]]
        );
      by_slot[sample_slot[i]] = sample_latency[i];
    end
    foreach (sample_register[i])
      if (sample_register[i] != sample_block[i])
        $fatal(
            1,
            "frame mfi %0d: LATENCY reads %0d, %0d cycles from the block's first bit to its first word",
            sample_mfi[i],
            sample_register[i],
            sample_block[i]
        );

    rx_wait_delivered();
    $display("rx_latency %s: %0d frames, bound %0d cycles", name, samples, bound);
    foreach (by_slot[i]) result($sformatf("latency_slot%0d", i), $sformatf("%0d", by_slot[i]));
    finish_tx();
  endtask

  // TEST: RX_LOCK
  // Lock time counts from the cycle that completes the first whole alignment word received
  // after RX_SRST ends.
  task automatic test_rx_lock();
    int            offsets      [$] = '{0, 1, 2, 63, 64, 65, 640, 1215, 1216, 1217, 1278, 1279};
    longint        frame_length;
    longint        release_edge;
    longint        release_bits;
    longint        first_word;
    longint        word_edge;
    longint        lock_edge;
    longint        limit;
    real           lock_frames;
    real           lock_max;
    logic   [31:0] status;

    frame_length = frame_bits(test_mode);
    tx_configure(test_mode, 1'b0, 32'h0);
    rx_start_loopback(0, 0, 0.0);
    line.mode     = READY_ALWAYS;
    client.mode   = SOURCE_RATE;
    client.enable = 1'b1;
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_SYNC);
    lock_max = 0.0;
    limit    = frames_to_cycles(6.0, test_mode);

    for (int rotation = 0; rotation < 4; rotation++) begin
      foreach (offsets[i]) begin
        reg_write(REG_CTRL, ctrl_value | 32'h2);
        receiver.rotation = rotation;
        receiver.restart(offsets[i]);
        while (!receiver.restart_done) @(posedge i_clk);
        reg_write(REG_IRQ_STATUS, IRQ_MASK);
        wait_cycles(2);
        if (o_irq) $fatal(1, "o_irq high after clearing IRQ_STATUS");

        reg_write(REG_CTRL, ctrl_value & ~32'h2);
        release_edge = now();
        release_bits = receiver.delivered_bits;
        reg_expect(REG_STATUS, 32'(ALIGN_HUNT), 32'h3 << STATUS_RX_STATE_LSB);
        first_word = receiver.restart_frame_bit;
        while (first_word < release_bits) first_word += frame_length;
        word_edge = release_edge + (first_word + ALIGN_BITS - release_bits + LINE_BITS - 1) /
            LINE_BITS;
        while (!o_irq) begin
          if (now() > release_edge + limit)
            $fatal(
                1,
                "no lock at rotation %0d offset %0d within %0d cycles",
                rotation * 90,
                offsets[i],
                limit
            );
          @(posedge i_clk);
        end
        lock_edge   = now();
        lock_frames = real'(lock_edge - word_edge) / frame_cycles(test_mode);
        if (lock_frames > lock_max) lock_max = lock_frames;
        reg_read(REG_STATUS, status);
        $display("rx_lock %s: rotation %0d offset %0d: lock %0d cycles after release, %0.2f frames",
                 mode_name(test_mode), rotation * 90, offsets[i], lock_edge - release_edge,
                 lock_frames);
        if (status[STATUS_RX_STATE_LSB+:2] != ALIGN_SYNC ||
            status[STATUS_RX_ROTATION_LSB+:2] != 2'(rotation))
          $fatal(1, "STATUS 0x%08h after lock at rotation %0d", status, rotation * 90);
        if (lock_frames > real'(LOCK_FRAMES_MAX))
          $fatal(
              1,
              "lock took %0.2f frames at rotation %0d offset %0d",
              lock_frames,
              rotation * 90,
              offsets[i]
          );
      end
    end
    $display("rx_lock %s: longest lock %0.2f frames", mode_name(test_mode), lock_max);
    result("lock_max_frames", $sformatf("%0.3f", lock_max));
    finish_tx();
  endtask

  // TEST: RX_SRST
  // RX_SRST is asserted twice in mid-traffic on a locked loopback. The first access after one
  // release is a read of STATUS and after the other a write of IRQ_STATUS, each with a client
  // word taken in the same cycle. The transmit side must not notice the receive reset.
  task automatic test_rx_srst(int rotation, int offset);
    localparam int ROUNDS = 2;
    localparam longint DELIVERED_WORDS = 64;  // words compared after a relock before the next round
    logic   [31:0] status;
    logic   [31:0] irq;
    bit            watching;
    bit            first_valid;
    bit            first_ready;
    bit            first_setup;
    int            hold_cycles;
    int            tx_frames_held;
    longint        held_cycles;
    longint        rx_words_held;
    longint        line_idle_held;
    longint        tready_low_held;
    longint        release_edge;
    longint        relock_cycles;
    longint        relock_max;
    longint        skipped;
    longint        compared;
    longint        gap_words       [$];
    real           frame_length;

    frame_length = frame_cycles(test_mode);
    rx_loopback_start(rotation, offset, 0.0);
    sink.allow_loss = 1'b1;
    wait_segment_frames(monitor.segment_frames + 4);
    skipped    = sink.skipped;
    relock_max = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      wait_cycles($urandom_range(int'(frame_length), 1));
      if (sink.skipped != skipped)
        $fatal(1, "round %0d: %0d words lost before the soft reset", round, sink.skipped - skipped);
      while (!o_rx_tvalid) @(posedge i_clk);
      compared = sink.compared;
      reg_write(REG_CTRL, ctrl_value | 32'h2);

      // held from the cycle after the write to the cycle of the releasing write
      hold_cycles     = int'(frame_length * (1.0 + 0.5 * real'(round)));
      held_cycles     = 0;
      rx_words_held   = 0;
      line_idle_held  = 0;
      tready_low_held = 0;
      tx_frames_held  = monitor.segment_frames;
      watching        = 1'b1;
      fork
        while (watching) begin
          @(posedge i_clk);
          if (watching) begin
            held_cycles++;
            if (o_rx_tvalid) rx_words_held++;
            if (!o_tx_line_valid) line_idle_held++;
            if (!o_tx_tready) tready_low_held++;
          end
        end
        begin
          wait_cycles(hold_cycles);
          reg_expect(REG_STATUS, 32'(ALIGN_HUNT), 32'h3 << STATUS_RX_STATE_LSB);
          client.mode = SOURCE_SATURATE;
          wait_cycles(2);
          reg_write(REG_CTRL, ctrl_value & ~32'h2);
          watching     = 1'b0;
          release_edge = now();
          fork
            if (round == 0) begin
              reg_read(REG_STATUS, status);
              reg_write(REG_IRQ_STATUS, IRQ_MASK);
            end else begin
              reg_write(REG_IRQ_STATUS, IRQ_MASK);
              reg_read(REG_STATUS, status);
            end
            begin
              @(posedge i_clk);
              first_valid = i_tx_tvalid;
              first_ready = o_tx_tready;
              first_setup = i_psel && !i_penable;
            end
          join
          client.mode = SOURCE_RATE;
        end
      join
      tx_frames_held = monitor.segment_frames - tx_frames_held;

      $display("rx_srst %s: round %0d held %0d cycles, %0d transmit frames started meanwhile",
               mode_name(test_mode), round, held_cycles, tx_frames_held);
      if (rx_words_held != 0) $fatal(1, "%0d receive client words in RX soft reset", rx_words_held);
      if (line_idle_held != 0 || tready_low_held != 0)
        $fatal(
            1,
            "transmit disturbed by RX soft reset: line valid low %0d cycles, tready low %0d cycles",
            line_idle_held,
            tready_low_held
        );
      if (tx_frames_held == 0) $fatal(1, "no transmit frame started during the RX soft reset");
      if (!first_setup || !first_valid || !first_ready)
        $fatal(
            1,
            "first cycle after the RX soft reset: APB setup %0d, tvalid %0d, tready %0d",
            first_setup,
            first_valid,
            first_ready
        );
      if (status[STATUS_RX_STATE_LSB+:2] == ALIGN_SYNC)
        $fatal(1, "STATUS 0x%08h right after the RX soft reset", status);
      reg_read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_SYNC] || irq[IRQ_LOF])
        $fatal(1, "IRQ_STATUS 0x%08h after the clearing write", irq);

      // relock and delivery from the new lock on
      wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
      relock_cycles = now() - release_edge;
      if (relock_cycles > relock_max) relock_max = relock_cycles;
      reg_read(REG_IRQ_STATUS, irq);
      if (!irq[IRQ_SYNC] || irq[IRQ_LOF]) $fatal(1, "IRQ_STATUS 0x%08h after the relock", irq);
      while (sink.compared < compared + DELIVERED_WORDS) begin
        if (now() > release_edge + frames_to_cycles(10.0, test_mode))
          $fatal(1, "round %0d: %0d words after the relock", round, sink.compared - compared);
        @(posedge i_clk);
      end
      if (sink.skipped == skipped) $fatal(1, "round %0d: no word lost across the reset", round);
      gap_words.push_back(sink.skipped - skipped);
      skipped = sink.skipped;
      $display("rx_srst %s: round %0d relock after %0d cycles, %0d words lost at the reset",
               mode_name(test_mode), round, relock_cycles, gap_words[$]);
    end

    rx_wait_delivered();
    if (sink.skipped != skipped)
      $fatal(1, "%0d words lost after the last relock", sink.skipped - skipped);
    snapshot();
    expect_counter(CNT_RX_WORDS, longint'(sink.received));
    expect_counter(CNT_LOF, 0);
    expect_counter(CNT_HDR_ERR, 0);
    expect_counter(CNT_LOM, 0);
    if (line.underruns != 0 || client.ready_low_cycles != 0)
      $fatal(
          1, "%0d underrun cycles, tready low %0d cycles", line.underruns, client.ready_low_cycles
      );
    result("rx_words", $sformatf("%0d", sink.compared));
    result("rx_words_skipped", $sformatf("%0d", sink.skipped));
    result("relock_max_cycles", $sformatf("%0d", relock_max));
    finish_tx();
  endtask

  // TEST: RX_LONGRUN
  // Loopback with channel errors over +frames=N frames, run outside the regression. The client
  // stays idle and nothing is dumped, because only the alignment words matter here. Any loss of
  // frame fails at once.
  task automatic test_rx_longrun(int rotation, int offset, real error_rate);
    longint unsigned        frames_before;
    longint unsigned        frames_after;
    longint unsigned        header_errors;
    longint                 start_edge;
    logic            [31:0] active;
    int                     frames;
    int                     first;
    string                  name;

    if (!$value$plusargs("frames=%d", frames)) frames = 1000;
    name = mode_name(test_mode);
    tx_configure(test_mode, 1'b0, 32'h0);
    client.close_dump();
    line.close_dump();
    sink.close_dump();
    reg_read(REG_RX_ACTIVE, active);
    if (active[15:12] != 4'd6) $fatal(1, "RX_ACTIVE 0x%08h, the long run needs TOL = 6", active);
    rx_start_loopback(rotation, offset, error_rate);
    line.mode = READY_ALWAYS;
    wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);

    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOF);
    snapshot();
    read_counter(CNT_RX_FRAMES, frames_before);
    first      = monitor.segment_frames;
    start_edge = now();
    timeout    = start_edge + frames_to_cycles(real'(frames) + 8.0, test_mode) + 10_000;
    while (monitor.segment_frames < first + frames) begin
      if (o_irq)
        $fatal(
            1,
            "loss of frame after %0d frames at a bit error rate of %0.1e",
            monitor.segment_frames - first,
            error_rate
        );
      @(posedge i_clk);
    end

    snapshot();
    read_counter(CNT_RX_FRAMES, frames_after);
    read_counter(CNT_HDR_ERR, header_errors);
    expect_counter(CNT_LOF, 0);
    reg_expect(REG_STATUS, 32'(ALIGN_SYNC), 32'h3 << STATUS_RX_STATE_LSB);
    $display("rx_longrun %s: %0d frames in %0d cycles at a bit error rate of %0.1e, %0d bit errors",
             name, frames, now() - start_edge, error_rate, receiver.errors_injected);
    $display("rx_longrun %s: %0d blocks output, %0d header errors, no loss of frame", name,
             frames_after - frames_before, header_errors);
    result("frames", $sformatf("%0d", frames));
    result("rx_frames", $sformatf("%0d", frames_after - frames_before));
    result("header_errors", $sformatf("%0d", header_errors));
    result("bit_errors", $sformatf("%0d", receiver.errors_injected));
    finish_tx();
  endtask

  // TEST: RX_CASE
  function automatic void read_case_keys(string path, ref string keys[string]);
    int    fd;
    int    split;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        text, fd
    ) != 0) begin
      text = trim_line(text);
      if (text.len() == 0 || text[0] == "#" || text.substr(0, 1) == "//") continue;
      split = -1;
      for (int i = 0; i < text.len() && split < 0; i++) if (text[i] == "=") split = i;
      if (split > 0) keys[text.substr(0, split-1)] = text.substr(split + 1, text.len() - 1);
    end
    $fclose(fd);
  endfunction

  function automatic longint unsigned case_number(string text);
    if (text.len() > 2 && text.substr(0, 1) == "0x")
      return longint'(text.substr(2, text.len() - 1).atohex());
    return longint'(text.atoi());
  endfunction

  task automatic test_rx_case(string name);
    string                  path;
    string                  keys      [string];
    string                  key;
    string                  unchecked;
    longint                 deadline;
    longint unsigned        value;
    logic            [31:0] status;
    path = {cases_dir, "/", name};
    read_case_keys({path, "/case.txt"}, keys);
    if (keys.exists("rx_cfg") && keys["rx_cfg"].substr(0, 11) != "reset values")
      $fatal(1, "case %s: receive configuration %s is not supported", name, keys["rx_cfg"]);
    sink.load_expected({path, "/rx_expect.hex"});
    sink.check = SINK_FILE;
    receiver.open_file({path, "/rx_line.hex"});
    line.mode = READY_ALWAYS;

    while (!receiver.file_done) @(posedge i_clk);
    deadline = now() + frames_to_cycles(real'(WINDOW_MAX + 2), MODE_RESET) + 1024;
    while (sink.expected_word.size() != 0) begin
      if (now() > deadline)
        $fatal(
            1,
            "case %s: %0d words compared, %0d still expected",
            name,
            sink.compared,
            sink.expected_word.size()
        );
      @(posedge i_clk);
    end
    wait_cycles(int'(2.0 * frame_cycles(MODE_RESET)));

    // expected state and counters of the case
    reg_read(REG_STATUS, status);
    if (keys.exists(
            "expect_rx_state"
        ) && longint'(status[STATUS_RX_STATE_LSB+:2]) != case_number(
            keys["expect_rx_state"]
        ))
      $fatal(
          1, "case %s: STATUS 0x%08h, expected RX_STATE %s", name, status, keys["expect_rx_state"]
      );
    if (keys.exists(
            "expect_rx_rotation"
        ) && longint'(status[STATUS_RX_ROTATION_LSB+:2]) != case_number(
            keys["expect_rx_rotation"]
        ))
      $fatal(
          1,
          "case %s: STATUS 0x%08h, expected RX_ROTATION %s",
          name,
          status,
          keys["expect_rx_rotation"]
      );
    if (keys.exists(
            "expect_rx_mode"
        ) && (!status[STATUS_RX_MODE_VALID] ||
              longint'(status[STATUS_RX_MODE_LSB+:6]) != case_number(
            keys["expect_rx_mode"]
        )))
      $fatal(
          1, "case %s: STATUS 0x%08h, expected RX_MODE %s", name, status, keys["expect_rx_mode"]
      );
    if (keys.exists("expect_rx_oh_user"))
      reg_expect(REG_RX_OH_USER, 32'(case_number(keys["expect_rx_oh_user"])));
    if (keys.exists("expect_words") && longint'(sink.compared) != case_number(keys["expect_words"]))
      $fatal(1, "case %s: %0d words, expected %s", name, sink.compared, keys["expect_words"]);
    snapshot();
    expect_counter(CNT_RX_WORDS, longint'(sink.received));
    for (cnt_index_e index = index.first();; index = index.next()) begin
      key = {"expect_", index.name().tolower()};
      if (keys.exists(key)) begin
        read_counter(index, value);
        if (value != case_number(keys[key]))
          $fatal(1, "case %s: %s reads %0d, expected %s", name, index.name(), value, keys[key]);
      end
      if (index == index.last()) break;
    end

    // keys without a check here are listed so that nothing is skipped silently
    unchecked = "";
    foreach (keys[k]) begin
      if (k.substr(0, 6) != "expect_" || k.substr(0, 10) == "expect_cnt_") continue;
      if (k == "expect_rx_state" || k == "expect_rx_rotation" || k == "expect_rx_mode" ||
          k == "expect_rx_oh_user" || k == "expect_words")
        continue;
      unchecked = {unchecked, " ", k};
    end
    if (unchecked.len() != 0)
      $display("rx_case %s: not checked by the testbench:%s", name, unchecked);
    $display("rx_case %s: %0d line words played, %0d client words compared", name,
             receiver.words_sent, sink.compared);
    result("rx_words", $sformatf("%0d", sink.compared));
    result("unchecked", unchecked);
    finish_tx();
  endtask

  // RECEIVE DUMP END
  // The line is held by now. The wait lets the last periods, commits and outputs finish, so the
  // counters are final.
  task automatic rx_dump_finish();
    longint unsigned        value;
    logic            [31:0] data;
    wait_cycles(int'(frames_to_cycles(4.0, MODE_RESET)) + 1024);
    snapshot();
    rx_dump.mark_snapshot();
    for (cnt_index_e index = index.first();; index = index.next()) begin
      read_counter(index, value);
      rx_dump.record(index.name(), value);
      if (index == index.last()) break;
    end
    reg_read(REG_RX_ACTIVE, data);
    rx_dump.record("RX_ACTIVE", 64'(data));
    reg_read(REG_RX_PASSES_ACTIVE, data);
    rx_dump.record("RX_PASSES_ACTIVE", 64'(data));
    rx_dump.close();
  endtask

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
      "tx_modes", "rx_lock", "rx_case": timeout = 400_000;
      default: timeout = 100_000;
    endcase
    void'($value$plusargs("timeout=%d", timeout));

    line.mode = READY_HOLD;
    void'($system({"mkdir -p ", dump_dir}));
    sink.open_dump({dump_dir, "/rx_client.hex"});
    apply_reset(RESET_CYCLES);

    case (test_name)
      "tx_modes": test_tx_modes();
      "tx_rate": test_tx_rate();
      "tx_stall": test_tx_stall();
      "tx_srst": test_tx_srst();
      "tx_backpressure": test_tx_backpressure();
      "tx_prbs": test_tx_prbs();
      "regs_reset": test_regs_reset();
      "rx_loopback": test_rx_loopback(rotation, offset, error_rate, slip_frames, slip_bits);
      "rx_latency": test_rx_latency();
      "rx_lock": test_rx_lock();
      "rx_srst": test_rx_srst(rotation, offset);
      "rx_longrun": test_rx_longrun(rotation, offset, error_rate);
      "rx_case": begin
        if (!$value$plusargs("case=%s", case_name)) $fatal(1, "rx_case needs +case=NAME");
        test_rx_case(case_name);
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
  // Outputs are checked from the second cycle of a reset, because the reset is synchronous.
  logic reset_seen = 1'b0;
  logic tx_held_seen = 1'b0;
  logic rx_held_seen = 1'b0;

  always @(posedge i_clk) begin
    reset_seen   <= !i_rst_n;
    tx_held_seen <= tx_held;
    rx_held_seen <= rx_held;
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (edge_count < 2)
    !i_rst_n && reset_seen |-> !o_tx_tready && !o_tx_line_valid && !o_rx_tvalid && !o_pready)
  else
    $fatal(
        1,
        "i_rst_n low: tready %0d line valid %0d rx valid %0d pready %0d",
        o_tx_tready,
        o_tx_line_valid,
        o_rx_tvalid,
        o_pready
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
