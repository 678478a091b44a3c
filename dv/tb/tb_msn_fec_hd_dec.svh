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

// TEST: RX_CFG_EARLY
// Receive sets outside the configuration limit are committed before sync: on an idle line, in
// hunt on a line of noise and in presync. Each must raise RX_CFG_REJECTED and o_irq, leave
// nothing pending and keep the active set, and the next legal set must apply at once. The
// receiver then locks on the last legal set, and the decoder model checks the output from the
// dump, where every commit is listed so that the model judges the sets itself.
localparam real EARLY_NOISE_RATE = 0.5;  // line error rate that keeps the aligner in hunt
localparam int EARLY_NOISE_CYCLES = 400;

int early_commits = 0;  // commits logged in the receive dump by rx_commit_logged

// the inequality of the configuration limit and its range of W
function automatic bit early_legal(logic [31:0] cfg, logic [31:0] passes);
  return cfg[3:0] >= 4'd5 && int'(cfg[3:0]) <= WINDOW_MAX && limit_set_fits(cfg, passes);
endfunction

task automatic early_state(string what, logic [1:0] state);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (status[STATUS_RX_STATE_LSB+:2] != state)
    $fatal(1, "%s: STATUS 0x%08h, expected RX_STATE %0d", what, status, state);
endtask

task automatic early_irq(string what, bit rejected);
  logic [31:0] irq;
  reg_read(REG_IRQ_STATUS, irq);
  if (irq[IRQ_RX_CFG_REJECTED] != rejected || irq[IRQ_RX_CFG_APPLIED] == rejected)
    $fatal(
        1,
        "%s: IRQ_STATUS 0x%08h, expected %s",
        what,
        irq,
        rejected ? "RX_CFG_REJECTED alone" : "RX_CFG_APPLIED alone"
    );
  if (!o_irq) $fatal(1, "%s: o_irq low with IRQ_STATUS 0x%08h", what, irq);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  wait_cycles(2);
  if (o_irq) $fatal(1, "%s: o_irq high after clearing IRQ_STATUS", what);
endtask

task automatic early_active(string what, logic [31:0] cfg, logic [31:0] passes);
  logic [31:0] active;
  logic [31:0] active_passes;
  reg_read(REG_RX_ACTIVE, active);
  reg_read(REG_RX_PASSES_ACTIVE, active_passes);
  if (active != cfg || active_passes != passes)
    $fatal(
        1,
        "%s: RX_ACTIVE 0x%08h RX_PASSES_ACTIVE 0x%08h, expected 0x%08h 0x%08h",
        what,
        active,
        active_passes,
        cfg,
        passes
    );
  reg_expect(REG_RX_COMMIT, 32'h0);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
endtask

task automatic early_reject(string what, logic [31:0] cfg, logic [31:0] passes,
                            logic [31:0] kept_cfg, logic [31:0] kept_passes);
  if (early_legal(cfg, passes)) $fatal(1, "%s: the set to reject is legal", what);
  rx_commit_logged(cfg, passes);
  early_commits++;
  wait_cycles(2);
  early_irq(what, 1'b1);
  early_active(what, kept_cfg, kept_passes);
  $display("rx_cfg_early: %s rejected (RX_CFG 0x%08h, RX_PASSES 0x%05h)", what, cfg, passes[19:0]);
endtask

task automatic early_accept(string what, logic [31:0] cfg, logic [31:0] passes);
  if (!early_legal(cfg, passes)) $fatal(1, "%s: the set to apply is not legal", what);
  rx_commit_logged(cfg, passes);
  early_commits++;
  wait_cycles(2);
  early_irq(what, 1'b0);
  early_active(what, cfg, passes);
  $display("rx_cfg_early: %s applied (RX_CFG 0x%08h, RX_PASSES 0x%05h)", what, cfg, passes[19:0]);
endtask

function automatic logic [31:0] early_cfg(int window);
  logic [31:0] cfg;
  cfg = RX_CFG_RESET;
  cfg[3:0] = 4'(window);
  return cfg;
endfunction

function automatic logic [31:0] early_passes(logic [31:0] passes, m_sel_e m_sel, int value);
  logic [31:0] field;
  field = passes;
  field[PASSES_W*int'(m_sel)+:PASSES_W] = PASSES_W'(value);
  return field;
endfunction

task automatic test_rx_cfg_early(real error_rate);
  localparam logic [31:0] ONE_PASS = 32'h0001_1111;
  logic   [31:0] cfg_idle;
  logic   [31:0] passes_idle;
  logic   [31:0] cfg_hunt;
  logic   [31:0] passes_hunt;
  logic   [31:0] cfg_lock;
  logic   [31:0] passes_lock;
  logic   [31:0] limit_7;
  logic   [31:0] limit_5;
  logic   [31:0] step;
  logic   [31:0] status;
  longint        deadline;
  int            frames;

  if (!$value$plusargs("frames=%d", frames)) frames = 12;
  if (test_mode.m_sel != M_512) $fatal(1, "rx_cfg_early needs m = 512 for a long presync");
  limit_7 = limit_passes_field(7);
  limit_5 = limit_passes_field(5);
  if (limit_7 == 0 || limit_5 == 0)
    $fatal(1, "rx_cfg_early needs legal sets at W = 5 and 7, none at %0d engines", ENGINES);
  cfg_idle    = early_cfg(6);
  passes_idle = limit_passes_field(6);
  cfg_hunt    = early_cfg(5);
  passes_hunt = limit_5;
  cfg_lock    = early_cfg(7);
  passes_lock = 32'h0002_2222;
  rx_dump.record("rx_initial_active", 64'(RX_CFG_RESET));
  rx_dump.record("rx_initial_passes", 64'(RX_PASSES_RESET));
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  tx_configure(test_mode, 1'b0, 32'h0);
  line.mode = READY_ALWAYS;

  // idle line
  if (i_rx_line_valid || receiver.words_sent != 0) $fatal(1, "receive line not idle");
  early_state("idle line", ALIGN_HUNT);
  step = early_passes(RX_PASSES_RESET, M_256, int'(limit_7[3:0]) + 1);
  early_reject("idle line, one more pass at m = 256", RX_CFG_RESET, step, RX_CFG_RESET,
               RX_PASSES_RESET);
  early_reject("idle line, one more block", early_cfg(8), limit_7, RX_CFG_RESET, RX_PASSES_RESET);
  early_reject("idle line, W = 4", early_cfg(4), ONE_PASS, RX_CFG_RESET, RX_PASSES_RESET);
  early_reject("idle line, W = 0", early_cfg(0), ONE_PASS, RX_CFG_RESET, RX_PASSES_RESET);
  step = early_passes(RX_PASSES_RESET, M_384, 0);
  early_reject("idle line, no pass at m = 384", RX_CFG_RESET, step, RX_CFG_RESET, RX_PASSES_RESET);
  early_accept("idle line, W = 6 at the limit", cfg_idle, passes_idle);
  if (receiver.words_sent != 0) $fatal(1, "receive line not idle");

  // hunt on a line of noise
  rx_start_loopback(0, 0, EARLY_NOISE_RATE);
  while (receiver.words_sent == 0) @(posedge i_clk);
  wait_cycles(8);
  early_state("hunt", ALIGN_HUNT);
  early_reject("hunt, W = 9", early_cfg(9), ONE_PASS, cfg_idle, passes_idle);
  early_reject("hunt, one more block", early_cfg(7), passes_idle, cfg_idle, passes_idle);
  step = early_passes(passes_idle, M_512, 0);
  early_reject("hunt, no pass at m = 512", cfg_idle, step, cfg_idle, passes_idle);
  early_accept("hunt, W = 5 at the limit", cfg_hunt, passes_hunt);
  wait_cycles(EARLY_NOISE_CYCLES);
  early_state("hunt after the commits", ALIGN_HUNT);

  // presync, which lasts about one frame at m = 512
  step = early_passes(passes_hunt, M_512, int'(passes_hunt[19:16]) + 1);
  receiver.error_rate = error_rate;
  deadline = now() + frames_to_cycles(3.0, test_mode);
  do begin
    if (now() > deadline) $fatal(1, "no presync within three frames of a clean line");
    reg_read(REG_STATUS, status);
    if (status[STATUS_RX_STATE_LSB+:2] == ALIGN_SYNC) $fatal(1, "sync read before presync");
  end while (status[STATUS_RX_STATE_LSB+:2] != ALIGN_PRESYNC);
  early_reject("presync, one more pass at m = 512", cfg_hunt, step, cfg_hunt, passes_hunt);
  early_state("presync after the rejection", ALIGN_PRESYNC);
  early_accept("presync, W = 7 with two passes", cfg_lock, passes_lock);
  early_state("presync after the legal set", ALIGN_PRESYNC);

  // lock and traffic on the last legal set
  wait_rx_sync(test_mode, frames_to_cycles(3.0, test_mode) + 2000);
  early_active("sync", cfg_lock, passes_lock);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  rx_dump.record("rx_commits", 64'(early_commits));
  sink.check     = rx_dump.model_only ? SINK_NONE : SINK_LOOPBACK;
  client.mode    = SOURCE_RATE;
  rx_first_index = client.offered;
  client.enable  = 1'b1;
  wait_segment_frames(monitor.segment_frames + frames);
  rx_wait_delivered();
  early_active("end", cfg_lock, passes_lock);
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_LOF, 0);
  $display("rx_cfg_early %s: %0d words delivered, %0d line errors", mode_name(test_mode),
           sink.received, receiver.errors_injected);
  result("rx_words", $sformatf("%0d", sink.received));
  result("rx_commits", $sformatf("%0d", early_commits));
  finish_tx();
endtask
