// Register access, resets, segments and transmit checks shared by every top-level test.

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
          $sformatf("%0d:0x%03h:0x%08h", now() - segment_start_edge, tx_cfg_shadow, tx_user_shadow)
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
