// Decoder tests of the top-level testbench, checked against the decoder model.

// BUILD AND RECEIVE CONFIGURATION
// A test that needs a build with more engines names it with +engines=N, so that it fails on the
// wrong build rather than running with cut slots.
task automatic check_engines();
  int engines;
  if ($value$plusargs("engines=%d", engines) && engines != ENGINES)
    $fatal(1, "test %s needs %0d engines, this build has %0d", test_name, engines, ENGINES);
endtask

// +rx_window=W and +rx_passes=HEX are committed before the receiver is in sync, so they apply at
// once and hold for the whole test.
task automatic rx_configure();
  int          window;
  logic [31:0] passes;
  logic [31:0] cfg;
  logic [31:0] irq;
  bit          change;
  cfg    = RX_CFG_RESET;
  passes = RX_PASSES_RESET;
  change = 1'b0;
  if ($value$plusargs("rx_window=%d", window)) begin
    cfg[3:0] = 4'(window);
    change   = 1'b1;
  end
  if ($value$plusargs("rx_passes=%h", passes)) change = 1'b1;
  if (!change) return;
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_PASSES, passes);
  reg_write(REG_RX_COMMIT, 32'h1);
  wait_cycles(2);
  reg_read(REG_IRQ_STATUS, irq);
  if (irq[IRQ_RX_CFG_REJECTED])
    $fatal(1, "RX_CFG 0x%08h with RX_PASSES 0x%08h rejected at %0d engines", cfg, passes, ENGINES);
  reg_expect(REG_RX_ACTIVE, cfg);
  reg_expect(REG_RX_PASSES_ACTIVE, passes);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
endtask

longint unsigned counter_base[cnt_index_e];  // counters at the start of the receive dump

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
    rx_dump.record(index.name(), value - (counter_base.exists(index) ? counter_base[index] : 0));
    if (index == index.last()) break;
  end
  reg_read(REG_RX_ACTIVE, data);
  rx_dump.record("RX_ACTIVE", 64'(data));
  reg_read(REG_RX_PASSES_ACTIVE, data);
  rx_dump.record("RX_PASSES_ACTIVE", 64'(data));
  rx_dump.close();
endtask

// TEST: DEC_SRST
// A burst of line errors makes blocks uncorrectable, and RX_SRST is written while they are in the
// window and their tuser words are coming out. The first cycle after the release carries an APB
// read of STATUS and a client beat. The receive dump restarts at the release, so the decoder
// model checks everything after it, with the counters taken relative to a snapshot in the hold.

task automatic test_dec_srst();
  localparam real BURST_RATE = 2e-2;
  localparam real BURST_FRAMES = 2.0;
  logic            [31:0] status;
  longint unsigned        uncorrectable;
  longint unsigned        value;
  longint                 deadline;
  longint                 user_words;
  longint                 compared;
  bit                     first_valid;
  bit                     first_ready;
  bit                     first_setup;
  real                    frame_length;
  int                     frames;

  if (!$value$plusargs("frames=%d", frames)) frames = 30;
  frame_length = frame_cycles(test_mode);
  rx_loopback_start(0, 0, 0.0);
  sink.allow_loss = 1'b1;
  wait_segment_frames(monitor.segment_frames + 4);

  // burst
  receiver.error_rate = BURST_RATE;
  wait_cycles(int'(BURST_FRAMES * frame_length));
  receiver.error_rate = 0.0;
  deadline = now() + frames_to_cycles(real'(WINDOW_MAX + 2), test_mode);
  while (sink.user_words == 0) begin
    if (now() > deadline)
      $fatal(1, "no uncorrectable block after %0d line errors", receiver.errors_injected);
    @(posedge i_clk);
  end

  // The count of a block can follow its first tuser word, so it is polled before the reset.
  deadline = now() + frames_to_cycles(2.0, test_mode);
  do begin
    if (now() > deadline) $fatal(1, "%0d tuser words but CNT_UNCORR is 0", sink.user_words);
    snapshot();
    read_counter(CNT_UNCORR, uncorrectable);
  end while (uncorrectable == 0);

  // soft reset with marked blocks in the window
  // The dump also samples the edge that completes the write, which still carries the last word
  // before the reset, so the new dump starts one edge later.
  reg_write(REG_CTRL, ctrl_value | 32'h2);
  @(posedge i_clk);
  rx_dump.restart("after_srst");
  snapshot();
  read_counter(CNT_UNCORR, uncorrectable);
  for (cnt_index_e index = index.first();; index = index.next()) begin
    read_counter(index, value);
    counter_base[index] = value;
    if (index == index.last()) break;
  end
  wait_cycles(int'(frame_length));
  client.mode = SOURCE_SATURATE;
  wait_cycles(2);
  reg_write(REG_CTRL, ctrl_value & ~32'h2);
  fork
    reg_read(REG_STATUS, status);
    begin
      @(posedge i_clk);
      first_valid = i_tx_tvalid;
      first_ready = o_tx_tready;
      first_setup = i_psel && !i_penable;
    end
  join
  client.mode = SOURCE_RATE;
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

  // clean delivery after the relock
  user_words = sink.user_words;
  compared   = sink.compared;
  wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
  wait_segment_frames(monitor.segment_frames + frames);
  rx_wait_delivered();
  if (sink.user_words != user_words)
    $fatal(1, "%0d tuser words after the RX soft reset", sink.user_words - user_words);
  if (sink.compared == compared) $fatal(1, "no word delivered after the RX soft reset");
  $display("dec_srst %s: %0d line errors in the burst, %0d uncorrectable blocks, %0d tuser words",
           mode_name(test_mode), receiver.errors_injected, uncorrectable, user_words);
  $display("dec_srst %s: %0d words compared after the relock", mode_name(test_mode),
           sink.compared - compared);
  result("rx_words", $sformatf("%0d", sink.compared));
  finish_tx();
endtask
