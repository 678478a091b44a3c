// Configuration limit, interrupt, counter, commit and reset tests of the top-level testbench.

// CONFIGURATION LIMIT
function automatic bit limit_fits(int passes, int window, int m);
  return longint'(passes) * (longint'(window) - 1) * LINE_BITS <= longint'(ENGINES) * longint'(m);
endfunction

// most passes that fit at m and W, capped by the register field
function automatic int limit_passes(int window, int m);
  int passes;
  passes = ENGINES * m / ((window - 1) * HD_LINE_W);
  return (passes > 15) ? 15 : passes;
endfunction

// RX_PASSES with the most passes at every m, 0 when some m fits none
function automatic logic [31:0] limit_passes_field(int window);
  logic [31:0] field;
  int          passes;
  field = '0;
  for (int s = 0; s < NUM_M; s++) begin
    passes = limit_passes(window, int'(mode_m(m_sel_e'(s))));
    if (passes == 0) return '0;
    field[PASSES_W*s+:PASSES_W] = PASSES_W'(passes);
  end
  return field;
endfunction

function automatic bit limit_set_fits(logic [31:0] cfg, logic [31:0] passes);
  int field;
  for (int s = 0; s < NUM_M; s++) begin
    field = int'(passes[PASSES_W*s+:PASSES_W]);
    if (field == 0 || !limit_fits(field, int'(cfg[3:0]), int'(mode_m(m_sel_e'(s))))) return 1'b0;
  end
  return 1'b1;
endfunction

// The legal set closest to the limit at m, among those where one more pass and one more block
// (below W = 8) both break it. Returns its window, or 0 when no set is legal at this engine count.
function automatic int limit_window(m_sel_e m_sel);
  int          m;
  int          best;
  int          best_load;
  int          passes;
  logic [31:0] field;
  m         = int'(mode_m(m_sel));
  best      = 0;
  best_load = 0;
  for (int window = 5; window <= WINDOW_MAX; window++) begin
    field = limit_passes_field(window);
    if (field == 0) continue;
    passes = int'(field[PASSES_W*int'(m_sel)+:PASSES_W]);
    if (passes == 15) continue;
    if (window < WINDOW_MAX && limit_fits(passes, window + 1, m)) continue;
    if (passes * (window - 1) >= best_load) begin
      best      = window;
      best_load = passes * (window - 1);
    end
  end
  return best;
endfunction

// A legal set for tests that need one: the reset set when it fits, else the limit set of the
// test's m.
task automatic legal_rx_set(output logic [31:0] cfg, output logic [31:0] passes);
  int window;
  cfg    = RX_CFG_RESET;
  passes = RX_PASSES_RESET;
  if (limit_set_fits(cfg, passes)) return;
  window = limit_window(test_mode.m_sel);
  if (window == 0)
    $fatal(
        1,
        "test %s needs a legal receive configuration, none exists at %0d engines",
        test_name,
        ENGINES
    );
  cfg[3:0] = 4'(window);
  passes   = limit_passes_field(window);
endtask

task automatic rx_commit(logic [31:0] cfg, logic [31:0] passes);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_PASSES, passes);
  reg_write(REG_RX_COMMIT, 32'h1);
endtask

// Before sync the set applies at once.
task automatic rx_commit_accepted(logic [31:0] cfg, logic [31:0] passes);
  logic [31:0] irq;
  rx_commit(cfg, passes);
  wait_cycles(2);
  reg_read(REG_IRQ_STATUS, irq);
  if (irq[IRQ_RX_CFG_REJECTED] || !irq[IRQ_RX_CFG_APPLIED])
    $fatal(
        1,
        "RX_CFG 0x%08h with RX_PASSES 0x%08h at %0d engines: IRQ_STATUS 0x%08h, expected applied",
        cfg,
        passes,
        ENGINES,
        irq
    );
  reg_expect(REG_RX_ACTIVE, cfg);
  reg_expect(REG_RX_PASSES_ACTIVE, passes);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
endtask

// Nothing is pending after a rejection, and the active set stays over the next two frames.
task automatic rx_commit_rejected(logic [31:0] cfg, logic [31:0] passes, string what);
  logic [31:0] active;
  logic [31:0] active_passes;
  logic [31:0] irq;
  reg_read(REG_RX_ACTIVE, active);
  reg_read(REG_RX_PASSES_ACTIVE, active_passes);
  rx_commit(cfg, passes);
  wait_cycles(2);
  reg_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_RX_CFG_REJECTED] || irq[IRQ_RX_CFG_APPLIED])
    $fatal(
        1,
        "%s: RX_CFG 0x%08h with RX_PASSES 0x%08h at %0d engines: IRQ_STATUS 0x%08h, expected rejected",
        what,
        cfg,
        passes,
        ENGINES,
        irq
    );
  reg_expect(REG_RX_COMMIT, 32'h0);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
  wait_cycles(int'(2.0 * frame_cycles(test_mode)));
  reg_expect(REG_RX_ACTIVE, active);
  reg_expect(REG_RX_PASSES_ACTIVE, active_passes);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_RX_CFG_APPLIED);
  $display("rx_cfg_limit %s: %s rejected (RX_CFG 0x%08h, RX_PASSES 0x%08h)", mode_name(test_mode),
           what, cfg, passes);
endtask

// Sets that meet the inequality of the configuration limit but not its ranges: W of 4, 9 and 0
// with one pass at every m, and no pass at the test's m or at another m.
task automatic rx_range_rejections(logic [31:0] cfg, logic [31:0] passes);
  localparam logic [31:0] ONE_PASS = 32'h0001_1111;
  int            windows[3] = '{4, 9, 0};
  logic   [31:0] step;
  m_sel_e        other;
  step = cfg;
  foreach (windows[i]) begin
    step[3:0] = 4'(windows[i]);
    rx_commit_rejected(step, ONE_PASS, $sformatf("W = %0d", windows[i]));
  end
  step = passes;
  step[PASSES_W*int'(test_mode.m_sel)+:PASSES_W] = '0;
  rx_commit_rejected(cfg, step, $sformatf("no pass at m = %0d", mode_m(test_mode.m_sel)));
  other = (test_mode.m_sel == M_512) ? M_256 : M_512;
  step = passes;
  step[PASSES_W*int'(other)+:PASSES_W] = '0;
  rx_commit_rejected(cfg, step, $sformatf("no pass at m = %0d", mode_m(other)));
endtask

// TEST: RX_CFG_LIMIT
// The set at the limit of the test's m is committed before sync and carries the loopback, and
// the sets one pass and one block above it are rejected under traffic, followed by sets outside
// the ranges of W and passes. With no legal set at this engine count, the lowest set (W = 5, one
// pass) is rejected instead, and the traffic runs on the reset set.
task automatic test_rx_cfg_limit(real error_rate);
  m_sel_e        m_sel;
  int            m;
  int            window;
  int            passes_m;
  int            frames;
  logic   [31:0] cfg;
  logic   [31:0] passes;
  logic   [31:0] step;
  string         name;

  if (!$value$plusargs("frames=%d", frames)) frames = 20;
  name   = mode_name(test_mode);
  m_sel  = test_mode.m_sel;
  m      = int'(mode_m(m_sel));
  window = limit_window(m_sel);
  cfg    = RX_CFG_RESET;
  passes = 32'h0001_1111;
  if (window == 0) begin
    cfg[3:0] = 4'd5;
    $display("rx_cfg_limit %s: no legal receive configuration at %0d engines", name, ENGINES);
    for (int s = 0; s < NUM_M; s++)
    if (!limit_fits(1, 5, int'(mode_m(m_sel_e'(s)))))
      $display(
          "rx_cfg_limit %s: m = %0d needs %0d bits per period at W = 5, %0d engines give %0d",
          name,
          mode_m(
              m_sel_e'(s)
          ),
          4 * HD_LINE_W,
          ENGINES,
          ENGINES * mode_m(
              m_sel_e'(s)
          )
      );
    rx_commit_rejected(cfg, passes, "lowest set before sync");
    result("legal_window", "none");
  end else begin
    cfg[3:0] = 4'(window);
    passes   = limit_passes_field(window);
    passes_m = int'(passes[PASSES_W*int'(m_sel)+:PASSES_W]);
    $display("rx_cfg_limit %s: W = %0d, RX_PASSES 0x%05h, %0d passes use %0d of %0d bits", name,
             window, passes[19:0], passes_m, passes_m * (window - 1) * HD_LINE_W, ENGINES * m);
    rx_commit_accepted(cfg, passes);
    result("legal_window", $sformatf("%0d", window));
    result("legal_passes", $sformatf("0x%05h", passes[19:0]));
  end

  rx_loopback_start(0, 0, error_rate);
  if (rx_dump.model_only) sink.check = SINK_NONE;
  wait_segment_frames(monitor.segment_frames + 4);

  // one step above the limit, under traffic
  if (window == 0) begin
    rx_commit_rejected(cfg, passes, "lowest set in sync");
    rx_commit_rejected(RX_CFG_RESET, RX_PASSES_RESET, "reset set in sync");
  end else begin
    step = passes;
    step[PASSES_W*int'(m_sel)+:PASSES_W] = PASSES_W'(passes_m + 1);
    rx_commit_rejected(cfg, step, "one more pass");
    if (window < WINDOW_MAX) begin
      step = cfg;
      step[3:0] = 4'(window + 1);
      rx_commit_rejected(step, passes, "one more block");
    end
  end
  rx_range_rejections(cfg, passes);

  wait_segment_frames(monitor.segment_frames + frames);
  rx_wait_delivered();
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_LOF, 0);
  if (!rx_dump.model_only) begin
    expect_counter(CNT_UNCORR, 0);
    if (sink.user_words != 0 || sink.skipped != 0)
      $fatal(1, "%0d tuser words, %0d words lost", sink.user_words, sink.skipped);
  end
  $display("rx_cfg_limit %s: %0d words delivered, %0d channel errors", name, sink.received,
           receiver.errors_injected);
  result("rx_words", $sformatf("%0d", sink.received));
  finish_tx();
endtask

// INTERRUPTS
logic [31:0] irq_enable_value = '0;

task automatic irq_enable(logic [31:0] value);
  reg_write(REG_IRQ_ENABLE, value);
  irq_enable_value = value & IRQ_MASK;
endtask

// o_irq is sampled with the read data, so both belong to the same cycle.
task automatic irq_read(output logic [31:0] status);
  logic error;
  logic level;
  apb.read(REG_IRQ_STATUS, status, error);
  level = o_irq;
  if (error) $fatal(1, "APB read of IRQ_STATUS returned pslverr");
  if (level !== |(status & irq_enable_value))
    $fatal(
        1, "o_irq %0d with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", level, status, irq_enable_value
    );
  if (status[IRQ_SD_OVERRUN] || (status[IRQ_TX_UNDERRUN] && line.underruns == 0))
    $fatal(1, "IRQ_STATUS 0x%08h: an SD overrun or an underrun that the line never saw", status);
endtask

task automatic irq_wait_set(irq_index_e source, longint limit);
  logic   [31:0] status;
  longint        deadline;
  deadline = now() + limit;
  forever begin
    irq_read(status);
    if (status[source]) break;
    if (now() > deadline)
      $fatal(1, "IRQ_STATUS.%s not set within %0d cycles (0x%08h)", source.name(), limit, status);
    wait_cycles(4);
  end
endtask

// Line bursts that break headers and blocks without a loss of frame: one frame at a time, with
// the window flushed before the next burst.
task automatic irq_burst_until(irq_index_e source);
  logic [31:0] status;
  for (int burst = 0; burst < 6; burst++) begin
    receiver.error_rate = 0.1;
    wait_cycles(int'(frame_cycles(test_mode)));
    receiver.error_rate = 0.0;
    wait_cycles(int'(real'(WINDOW_MAX + 3) * frame_cycles(test_mode)));
    irq_read(status);
    if (status[source]) return;
  end
  $fatal(1, "IRQ_STATUS.%s not set after six bursts at 0.1", source.name());
endtask

task automatic irq_trigger(irq_index_e source, int round);
  logic   [31:0] cfg;
  logic   [31:0] passes;
  mode_t         next_mode;
  longint        frame_limit;
  frame_limit = frames_to_cycles(3.0, test_mode) + 256;
  case (source)
    IRQ_TX_CFG_APPLIED: begin
      tx_commit(test_mode, 1'b0, 32'hD000_0000 | 32'(round));
      irq_wait_set(source, frame_limit);
    end
    IRQ_TX_CFG_REJECTED: begin
      reg_write(REG_TX_CFG, 32'h0000_003E);
      reg_write(REG_TX_COMMIT, 32'h1);
      reg_write(REG_TX_CFG, tx_cfg_value(test_mode, 1'b0));
      irq_wait_set(source, 16);
    end
    IRQ_RX_CFG_APPLIED: begin
      // in sync a new W would wait for an empty window, so only the passes change
      reg_read(REG_RX_ACTIVE, cfg);
      passes = limit_passes_field(int'(cfg[3:0]));
      if (passes == 0)
        $fatal(
            1, "RX_CFG_APPLIED: no legal RX_PASSES at W = %0d and %0d engines", cfg[3:0], ENGINES
        );
      rx_commit(cfg, passes);
      irq_wait_set(source, frame_limit);
      reg_expect(REG_RX_PASSES_ACTIVE, passes);
    end
    IRQ_RX_CFG_REJECTED: begin
      reg_read(REG_RX_ACTIVE, cfg);
      reg_read(REG_RX_PASSES_ACTIVE, passes);
      rx_commit(cfg, passes & ~32'hF);
      irq_wait_set(source, 16);
      reg_write(REG_RX_PASSES, passes);
    end
    IRQ_SYNC: begin
      reg_write(REG_CTRL, ctrl_value | 32'h2);
      wait_cycles(64);
      reg_write(REG_IRQ_STATUS, IRQ_MASK);
      reg_write(REG_CTRL, ctrl_value & ~32'h2);
      irq_wait_set(source, frames_to_cycles(6.0, test_mode) + 2000);
    end
    IRQ_LOF: begin
      receiver.error_rate = 0.5;
      irq_wait_set(source, frames_to_cycles(8.0, test_mode) + 1000);
      receiver.error_rate = 0.0;
      wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
    end
    IRQ_LOM: begin
      // Deleting exactly one frame keeps the alignment and skips one index.
      receiver.slip_bits  = -int'(frame_bits(test_mode));
      receiver.slip_cycle = receiver.cycle + 16;
      irq_wait_set(source, frames_to_cycles(4.0, test_mode) + 256);
      wait_cycles(int'(real'(WINDOW_MAX + 3) * frame_cycles(test_mode)));
    end
    IRQ_HDR_ERROR, IRQ_UNCORRECTABLE: irq_burst_until(source);
    IRQ_RX_MODE_CHANGE: begin
      next_mode       = test_mode;
      next_mode.t_sel = (test_mode.t_sel == T_2) ? T_3 : T_2;
      tx_commit(next_mode, 1'b0, 32'hD000_0100 | 32'(round));
      irq_wait_set(source, frames_to_cycles(12.0, test_mode) + 2000);
      test_mode = next_mode;
      wait_rx_sync(test_mode, frames_to_cycles(2.0, test_mode));
    end
    default:
    $fatal(
        1,
        "IRQ_STATUS.%s cannot be raised in this test (PRBS bits: prbs_e2e; underrun, SD overrun: none)",
        source.name()
    );
  endcase
endtask

// Set while masked, o_irq with the source enabled alone and with every other source, a clear of
// the other bits and a write without the strobe of its byte, then the clear.
task automatic irq_check_source(irq_index_e source, int round);
  logic [31:0] status;
  logic [31:0] source_bit;
  logic [ 3:0] other_bytes;
  source_bit  = 32'h1 << source;
  other_bytes = 4'hF & ~(4'h1 << (int'(source) / 8));
  irq_enable(32'h0);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  irq_read(status);
  if (status[source]) $fatal(1, "IRQ_STATUS.%s set before its event", source.name());

  irq_trigger(source, round);
  irq_read(status);
  irq_enable(source_bit);
  irq_read(status);
  if (!o_irq) $fatal(1, "o_irq low with IRQ_STATUS.%s set and enabled", source.name());
  irq_enable(IRQ_MASK & ~source_bit);
  irq_read(status);

  reg_write(REG_IRQ_STATUS, IRQ_MASK & ~source_bit);
  reg_write(REG_IRQ_STATUS, source_bit, other_bytes);
  irq_enable(source_bit);
  irq_read(status);
  if (!status[source])
    $fatal(1, "IRQ_STATUS.%s cleared by a write to other bits or bytes", source.name());

  reg_write(REG_IRQ_STATUS, source_bit);
  irq_read(status);
  if (status[source]) $fatal(1, "IRQ_STATUS.%s still set after its clear", source.name());
  $display("irq %s: set %0d masked, o_irq followed the enable and the clear", mode_name(test_mode),
           source.name());
endtask

// TEST: IRQ
// +irq_sources=HEX selects the bits to raise. RX_CFG_APPLIED needs a legal set at this engine
// count, and the PRBS bits are raised by prbs_e2e.
task automatic test_irq();
  logic [31:0] sources;
  logic [31:0] status;
  int          round;
  if (!$value$plusargs("irq_sources=%h", sources)) sources = IRQ_MASK;
  rx_loopback_start(0, 0, 0.0);
  sink.check = SINK_NONE;
  wait_segment_frames(monitor.segment_frames + 4);

  round = 0;
  for (int s = 0; s < IRQ_NUM; s++) begin
    if (!sources[s]) continue;
    irq_check_source(irq_index_e'(s), round);
    round++;
  end

  // two bits enabled, o_irq stays high until both are clear
  irq_enable(32'h1 << IRQ_TX_CFG_REJECTED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  irq_trigger(IRQ_TX_CFG_REJECTED, round);
  irq_trigger(IRQ_RX_CFG_REJECTED, round);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_REJECTED);
  irq_read(status);
  if (!o_irq) $fatal(1, "o_irq fell with RX_CFG_REJECTED still set");
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_REJECTED);
  irq_read(status);
  irq_enable(32'h0);
  result("irq_sources", $sformatf("0x%04h", sources));
  finish_tx();
endtask

// TEST: CNT_SNAPSHOT
// Under traffic in both directions, both halves of every snapshot read the same twice while the
// live counters move, and no counter goes down from one snapshot to the next.
task automatic test_cnt_snapshot();
  localparam int ROUNDS = 24;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [31:0] low_again;
  logic            [31:0] high_again;
  longint unsigned        value;
  longint unsigned        previous   [CNT_NUM];
  cnt_index_e             index;

  rx_loopback_start(0, 0, 0.0);
  while (sink.received == 0) @(posedge i_clk);
  for (int round = 0; round < ROUNDS; round++) begin
    wait_cycles($urandom_range(97, 3));
    snapshot();
    for (int i = 0; i < CNT_NUM; i++) begin
      index = cnt_index_e'(i);
      reg_read(REG_CNT_BASE + 12'(8 * i), low);
      reg_read(REG_CNT_BASE + 12'(8 * i + 4), high);
      reg_read(REG_CNT_BASE + 12'(8 * i), low_again);
      reg_read(REG_CNT_BASE + 12'(8 * i + 4), high_again);
      if (low_again != low || high_again != high)
        $fatal(
            1,
            "%s snapshot read 0x%08h_%08h, then 0x%08h_%08h without a new snapshot",
            index.name(),
            high,
            low,
            high_again,
            low_again
        );
      value = {high, low};
      if (round != 0 && value < previous[i])
        $fatal(1, "%s went from %0d down to %0d", index.name(), previous[i], value);
      if (round != 0 && (index == CNT_TX_WORDS || index == CNT_RX_WORDS) && value == previous[i])
        $fatal(1, "%s did not move between two snapshots under traffic", index.name());
      previous[i] = value;
    end
  end

  rx_wait_delivered();
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_LOF, 0);
  expect_counter(CNT_UNCORR, 0);
  $display("cnt_snapshot %s: %0d snapshots read twice under traffic", mode_name(test_mode), ROUNDS);
  result("snapshots", $sformatf("%0d", ROUNDS));
  finish_tx();
endtask

// TEST: TX_COMMIT_FRAME
// Each commit of TX_OH_USER is followed at once by a snapshot, whose access phase is two cycles
// after the commit's. The snapshot holds the frames counted up to the cycle after the commit,
// which are exactly those that keep the old set, so CNT_TX_FRAMES there is N and frame N of the
// segment must be the first with the new value, and frame N-1 the last with the old one. A
// snapshot before the commit counts the rounds in which a frame start falls between the two.
// A commit made during a drain applies to the second frame of the new mode.
task automatic test_tx_commit_frame();
  localparam int ROUNDS = 16;
  localparam logic [31:0] USER_BASE = 32'hE000_0000;
  longint unsigned        frames_before;
  longint unsigned        frames_after;
  longint unsigned        frames_now;
  longint                 commit_edge;
  logic            [31:0] user;
  logic            [31:0] old_user;
  logic            [31:0] drain_user;
  logic            [31:0] late_user;
  logic            [31:0] status;
  int                     old_frame       [$];
  int                     new_frame       [$];
  logic            [31:0] old_value       [$];
  logic            [31:0] new_value       [$];
  int                     base;
  int                     bracketed;
  int                     new_mode_frames;
  mode_t                  next_mode;
  frame_info_t            frame;

  tx_configure(test_mode, 1'b0, USER_BASE);
  line.mode     = READY_ALWAYS;
  client.mode   = SOURCE_RATE;
  client.enable = 1'b1;
  wait_segment_frames(3);
  old_user  = USER_BASE;
  bracketed = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    wait_cycles($urandom_range(int'(frame_cycles(test_mode)), 1));
    user = USER_BASE | 32'(round + 1);
    reg_write(REG_TX_OH_USER, user);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED);
    snapshot();
    read_counter(CNT_TX_FRAMES, frames_before);
    reg_write(REG_TX_COMMIT, 32'h1);
    commit_edge = now();
    snapshot();
    if (now() != commit_edge + 2)
      $fatal(1, "snapshot completed at edge %0d, the commit at %0d", now(), commit_edge);
    read_counter(CNT_TX_FRAMES, frames_after);
    if (frames_after < frames_before)
      $fatal(1, "CNT_TX_FRAMES went from %0d down to %0d", frames_before, frames_after);
    do reg_read(REG_IRQ_STATUS, status); while (!status[IRQ_TX_CFG_APPLIED]);

    // next commit once frame N is counted
    do begin
      snapshot();
      read_counter(CNT_TX_FRAMES, frames_now);
    end while (frames_now <= frames_after);
    if (frames_before != frames_after) bracketed++;
    old_frame.push_back(int'(frames_after - tx_frames_base) - 1);
    old_value.push_back(old_user);
    new_frame.push_back(int'(frames_after - tx_frames_base));
    new_value.push_back(user);
    old_user = user;
  end

  // commit during a drain
  next_mode  = hd_mode((int'(test_mode.m_sel) + 1) % 5 + 5 * int'(test_mode.t_sel));
  drain_user = USER_BASE | 32'h0000_0A00;
  late_user  = USER_BASE | 32'h0000_0B00;
  tx_commit(next_mode, 1'b0, drain_user);
  while (!(monitor.have_last && monitor.last_frame.drain != 0)) @(posedge i_clk);
  reg_write(REG_TX_OH_USER, late_user);
  reg_write(REG_TX_COMMIT, 32'h1);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_TX_COMMIT_PENDING] || !status[STATUS_TX_DRAIN])
    $fatal(1, "STATUS 0x%08h after a commit during the drain", status);
  wait_mode_frames(next_mode, 4);

  base = segment_first_frame();
  foreach (new_frame[i]) begin
    if (old_frame[i] >= 0 && monitor.frames[base+old_frame[i]].user != old_value[i])
      $fatal(
          1,
          "commit %0d: frame %0d, counted before the cycle after it, carries 0x%08h, expected 0x%08h",
          i,
          old_frame[i],
          monitor.frames[base+old_frame[i]].user,
          old_value[i]
      );
    if (monitor.frames[base+new_frame[i]].user != new_value[i])
      $fatal(
          1,
          "commit %0d: CNT_TX_FRAMES names frame %0d as the first after it, which carries 0x%08h, expected 0x%08h",
          i,
          new_frame[i],
          monitor.frames[base+new_frame[i]].user,
          new_value[i]
      );
  end
  new_mode_frames = 0;
  for (int i = base; i < monitor.frames.size(); i++) begin
    frame = monitor.frames[i];
    if (frame.drain != 0 && frame.user != drain_user)
      $fatal(
          1,
          "drain frame mfi %0d carries 0x%08h, expected 0x%08h",
          frame.mfi,
          frame.user,
          drain_user
      );
    if (frame.drain == 0 && frame.mode == next_mode) begin
      if (frame.user != ((new_mode_frames == 0) ? drain_user : late_user))
        $fatal(
            1,
            "frame %0d of the new mode (mfi %0d) carries 0x%08h",
            new_mode_frames,
            frame.mfi,
            frame.user
        );
      new_mode_frames++;
    end
  end
  $display(
      "tx_commit_frame %s: %0d commits, each with CNT_TX_FRAMES naming its first frame exactly",
      mode_name(test_mode), ROUNDS);
  $display("tx_commit_frame %s: %0d commits with a frame start between the snapshots", mode_name(
           test_mode), bracketed);
  result("commits_bracketing_a_frame_start", $sformatf("%0d", bracketed));
  finish_tx();
endtask

// TEST: RST_LOOPBACK
// i_rst_n in mid-frame on a locked loopback with traffic in both directions. The APB read of ID
// has its setup phase in the first cycle with i_rst_n high and its access phase in the next,
// together with a client beat. The receiver then locks again and delivers every later word.
task automatic test_rst_loopback();
  localparam longint DELIVERED_WORDS = 256;
  bit     first_setup;
  bit     first_access;
  bit     first_valid;
  bit     first_ready;
  longint received_before;
  longint compared_before;
  longint release_edge;
  longint skipped;

  rx_loopback_start(0, 0, 0.0);
  wait_segment_frames(monitor.segment_frames + 6);
  snapshot();
  expect_counter(CNT_LOF, 0);
  wait_cycles($urandom_range(int'(frame_cycles(test_mode)), 1));

  // Words still in the receiver are lost, so the sink skips them.
  sink.allow_loss = 1'b1;
  client.mode     = SOURCE_SATURATE;
  fork
    apply_reset(RESET_CYCLES);
    begin
      wait (!i_rst_n);
      wait (i_rst_n);
      @(posedge i_clk);
      first_setup = i_psel && !i_penable;
      @(posedge i_clk);
      first_access = i_psel && i_penable;
      first_valid  = i_tx_tvalid;
      first_ready  = o_tx_tready;
    end
  join
  release_edge    = now();
  received_before = sink.received;
  compared_before = sink.compared;
  $display("rst_loopback %s: after i_rst_n: APB setup %0d, access %0d, tvalid %0d, tready %0d",
           mode_name(test_mode), first_setup, first_access, first_valid, first_ready);
  if (!first_setup || !first_access || !first_valid)
    $fatal(1, "no APB transfer or client beat in the first cycles after i_rst_n");
  result("first_cycle_tready", $sformatf("%0d", first_ready));

  // relock on the new transmit stream, which restarts in the reset mode
  test_mode   = MODE_RESET;
  client.mode = SOURCE_RATE;
  line.mode   = READY_ALWAYS;
  wait_rx_sync(test_mode, frames_to_cycles(8.0, test_mode) + 4000);
  while (sink.compared < compared_before + DELIVERED_WORDS) begin
    if (now() > release_edge + frames_to_cycles(16.0, test_mode))
      $fatal(1, "%0d words delivered after the reset", sink.compared - compared_before);
    @(posedge i_clk);
  end
  skipped = sink.skipped;
  rx_wait_delivered();
  if (sink.skipped != skipped) $fatal(1, "%0d words lost after the relock", sink.skipped - skipped);
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received - received_before));
  expect_counter(CNT_LOF, 0);
  expect_counter(CNT_UNCORR, 0);
  $display("rst_loopback %s: %0d words compared after the reset, %0d skipped in all", mode_name(
           test_mode), sink.compared - compared_before, sink.skipped);
  result("rx_words", $sformatf("%0d", sink.compared - compared_before));
  finish_tx();
endtask

// TEST: RST_PULSE
// i_rst_n is low in exactly one cycle k in mid-traffic on a locked loopback, with the client
// always valid and the line always ready. The APB write of TX_OH_USER has its setup phase in cycle
// k, so its access phase and a client word are both attempted in cycle k + 1, the first cycle after
// the release. Each must complete in cycle k + 1 or k + 2, and the ports that carry transfers are
// low in cycles k and k + 1. The new chain starts in the reset mode. The receive dump restarts at
// the release, so the decoder model checks the relock and every later word, mark and counter.
localparam logic [31:0] PULSE_USER = 32'hA5C3_0F96;

// Called right after an edge, with no APB transfer in flight. The models are switched to the new
// segment at the falling edge of cycle k, once they have recorded cycle k - 1.
task automatic reset_pulse(output longint first_index);
  logic error;
  int   client_cycle;
  int   apb_cycle;
  $display("%s: i_rst_n low in the cycle that ends at edge %0d, in frame %0d of the segment",
           test_name, now() + 1, monitor.segment_frames);
  client.offer_in_reset = 1'b1;
  reset_watch.arm();
  i_rst_n <= 1'b0;
  fork
    apb.write(REG_TX_OH_USER, PULSE_USER, 4'hF, error);
    begin
      @(negedge i_clk);
      if (tx_samples.size() != 0)
        $fatal(1, "%0d transmit status samples were left unchecked at a reset", tx_samples.size());
      rx_dump.restart("after_rst");
      counter_base.delete();
      ctrl_value = '0;
      tx_held <= 1'b0;
      rx_held <= 1'b0;
      tx_cfg_shadow = TX_CFG_RESET;
      start_segment("reset", TX_CFG_RESET, 32'h0);
      client.clear_counts();
      line.underruns = 0;
      tx_frames_base = 0;
      @(posedge i_clk);
      i_rst_n <= 1'b1;
    end
  join
  tx_user_shadow = PULSE_USER;
  while (reset_watch.armed) @(posedge i_clk);
  client.offer_in_reset = 1'b0;

  // transfers attempted in the first cycle after the release
  if (reset_watch.rst_n[0] || !reset_watch.rst_n[1])
    $fatal(1, "i_rst_n was not low for exactly one cycle");
  if (!reset_watch.tvalid[1] || !reset_watch.psel[1] || !reset_watch.penable[1])
    $fatal(
        1,
        "first cycle after i_rst_n: tvalid %0d, APB access phase %0d",
        reset_watch.tvalid[1],
        reset_watch.psel[1] && reset_watch.penable[1]
    );
  client_cycle = reset_watch.client_done();
  apb_cycle    = reset_watch.apb_done();
  first_index  = longint'(reset_watch.tindex[1]);
  if (client_cycle == 0)
    $fatal(1, "client word %0d offered after i_rst_n was not taken by cycle k + 2", first_index);
  if (apb_cycle == 0 || error)
    $fatal(1, "APB write after i_rst_n: completed in cycle k + %0d, pslverr %0d", apb_cycle, error);
  $display("rst_pulse %s: client word %0d taken in cycle k + %0d, APB write completed in k + %0d",
           mode_name(test_mode), first_index, client_cycle, apb_cycle);
  result("pulse_client_cycle", $sformatf("%0d", client_cycle));
  result("pulse_apb_cycle", $sformatf("%0d", apb_cycle));
endtask

task automatic test_rst_pulse();
  localparam int FRAMES_AFTER = 12;
  longint first_index;
  longint received_before;
  longint skipped;
  int     window;
  int     target;

  window = int'(RX_CFG_RESET[3:0]);
  rx_loopback_start(0, 0, 0.0);
  client.mode     = SOURCE_SATURATE;
  sink.allow_loss = 1'b1;
  wait_segment_frames(monitor.segment_frames + window + 3);
  while (sink.received == 0) @(posedge i_clk);
  wait_cycles($urandom_range(int'(frame_cycles(test_mode)), 1));

  // Words that leave before cycle k count before the reset, and none arrives until the relock.
  reset_pulse(first_index);
  received_before = sink.received;
  reg_expect(REG_TX_OH_USER, PULSE_USER);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET);

  // relock on the new chain
  test_mode = MODE_RESET;
  wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
  while (sink.received == received_before) @(posedge i_clk);
  skipped = sink.skipped;
  target  = monitor.segment_frames + FRAMES_AFTER;
  while (monitor.segment_frames < target) begin
    rx_latency_read();
    wait_cycles(int'(LATENCY_READ_SPACING * frame_cycles(test_mode)));
  end
  rx_wait_delivered();
  rx_latency_read();
  if (sink.skipped != skipped)
    $fatal(1, "%0d words lost after the relock", sink.skipped - skipped);

  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received - received_before));
  expect_counter(CNT_LOF, 0);
  $display("rst_pulse %s: %0d words received after i_rst_n, the first taken after it %s",
           mode_name(test_mode), sink.received - received_before,
           sink.arrival_edge(first_index) < 0 ? "not among them" : "among them");
  result("rx_words_after_reset", $sformatf("%0d", sink.received - received_before));
  result("first_word_received", $sformatf("%0d", sink.arrival_edge(first_index) >= 0));
  finish_tx();
endtask

// TEST: TX_COMMIT_EDGE
// A transmit commit written one cycle before the transmit boundary of a frame, in its cycle and
// one cycle after it. The boundary is the cycle before the one in which CNT_TX_FRAMES counts the
// frame. The count cycle is found by snapshots, which hold the count from before an increment in
// their own cycle. At m = 256 ten frames take exactly 513 cycles of a full-rate line, so the
// count cycle is searched one snapshot per ten frames and then repeats. A commit before the
// boundary cycle reaches that frame, and a commit in it or after it reaches the next one.
task automatic test_tx_commit_edge();
  localparam int STRIDE_FRAMES = 10;
  localparam int STRIDE_CYCLES = 513;
  localparam int SEARCH_CYCLES = 53;  // longer than a frame
  localparam logic [31:0] USER_BASE = 32'hED6E_0000;
  longint unsigned        frames;
  longint unsigned        base_count;
  longint                 anchor;
  longint                 count_edge;
  longint                 boundary;
  longint                 target;
  int                     low;
  int                     high;
  int                     middle;
  int                     stride;
  int                     base;
  int                     index;
  logic            [31:0] old_user;
  logic            [31:0] user;

  if (test_mode.m_sel != M_256) $fatal(1, "tx_commit_edge runs at m = 256");
  tx_configure(test_mode, 1'b0, USER_BASE);
  line.mode     = READY_ALWAYS;
  client.mode   = SOURCE_RATE;
  client.enable = 1'b1;
  wait_segment_frames(8);

  // boundary search
  stride = 0;
  @(posedge i_clk);
  anchor = now() + 2;
  snapshot();
  if (now() != anchor) $fatal(1, "snapshot completed at edge %0d, expected %0d", now(), anchor);
  read_counter(CNT_TX_FRAMES, base_count);
  low  = 0;
  high = SEARCH_CYCLES;
  while (high - low > 1) begin
    middle = (low + high) / 2;
    stride++;
    tx_snapshot_at(anchor + longint'(stride) * STRIDE_CYCLES + longint'(middle), frames);
    if (frames == base_count + longint'(stride) * STRIDE_FRAMES) low = middle;
    else if (frames > base_count + longint'(stride) * STRIDE_FRAMES) high = middle;
    else
      $fatal(
          1,
          "CNT_TX_FRAMES %0d at offset %0d of stride %0d, expected at least %0d",
          frames,
          middle,
          stride,
          base_count + longint'(stride) * STRIDE_FRAMES
      );
  end
  count_edge = anchor + longint'(low);
  boundary   = count_edge - 1;

  // the count cycle repeats every ten frames: the count moves in its cycle and not before
  stride++;
  tx_snapshot_at(count_edge + longint'(stride) * STRIDE_CYCLES, frames);
  if (frames != base_count + longint'(stride) * STRIDE_FRAMES)
    $fatal(1, "CNT_TX_FRAMES %0d in the count cycle of stride %0d", frames, stride);
  stride++;
  tx_snapshot_at(count_edge + longint'(stride) * STRIDE_CYCLES + 1, frames);
  if (frames != base_count + longint'(stride) * STRIDE_FRAMES + 1)
    $fatal(1, "CNT_TX_FRAMES %0d one cycle after the count cycle of stride %0d", frames, stride);
  $display("tx_commit_edge: frame counted at edge %0d, boundary at %0d, then every %0d cycles",
           count_edge, boundary, STRIDE_CYCLES);

  // commits around the boundary
  base     = segment_first_frame();
  old_user = USER_BASE;
  for (int offset = -1; offset <= 1; offset++) begin
    stride += 2;
    user = USER_BASE | 32'(offset + 2);
    reg_write(REG_TX_OH_USER, user);
    target = boundary + longint'(stride) * STRIDE_CYCLES + longint'(offset);
    while (now() < target - 2) @(posedge i_clk);
    if (now() != target - 2) $fatal(1, "commit for edge %0d missed its start", target);
    reg_write(REG_TX_COMMIT, 32'h1);
    if (now() != target) $fatal(1, "commit completed at edge %0d, expected %0d", now(), target);
    index = int'(base_count + longint'(stride) * STRIDE_FRAMES - tx_frames_base);
    wait_segment_frames(index + 2);
    if (offset < 0) begin
      tx_edge_expect(base + index - 1, old_user, offset);
      tx_edge_expect(base + index, user, offset);
    end else begin
      tx_edge_expect(base + index, old_user, offset);
      tx_edge_expect(base + index + 1, user, offset);
    end
    old_user = user;
  end
  result("tx_boundary_edge", $sformatf("%0d", boundary));
  finish_tx();
endtask

// snapshot whose access phase completes at the given edge, and CNT_TX_FRAMES from it
task automatic tx_snapshot_at(longint target, output longint unsigned frames);
  while (now() < target - 2) @(posedge i_clk);
  if (now() != target - 2) $fatal(1, "snapshot for edge %0d missed its start", target);
  snapshot();
  read_counter(CNT_TX_FRAMES, frames);
endtask

task automatic tx_edge_expect(int index, logic [31:0] user, int offset);
  if (monitor.frames[index].user != user)
    $fatal(
        1,
        "commit %0d cycle(s) from the boundary: frame %0d (mfi %0d) carries 0x%08h, expected 0x%08h",
        offset,
        index,
        monitor.frames[index].mfi,
        monitor.frames[index].user,
        user
    );
endtask

// TEST: RX_CFG_TRAFFIC
// Receive sets committed in mid-frame under traffic. A set with the active W is pending until
// the next frame start on the receive line and applied within D_P cycles after it. A set that
// changes W waits with STATUS.RX_CFG_WAIT and applies when a mode change empties the window,
// within D_P cycles of the first frame of the new mode. Every commit goes to the receive dump,
// so the decoder model takes the passes from the same periods and checks the output.
localparam int RX_APPLY_CYCLES = 20;  // D_P
localparam int RX_POLL_CYCLES = 4;  // one IRQ_STATUS read

int rx_commit_count = 0;

task automatic rx_commit_logged(logic [31:0] cfg, logic [31:0] passes);
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_PASSES, passes);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_RX_COMMIT, 32'h1);
  rx_dump.record($sformatf("rx_commit%0d_cycle", rx_commit_count), 64'(rx_dump.cycle));
  rx_dump.record($sformatf("rx_commit%0d_cfg", rx_commit_count), 64'(cfg));
  rx_dump.record($sformatf("rx_commit%0d_passes", rx_commit_count), 64'(passes));
  rx_commit_count++;
endtask

// edge at which the receive line took the word holding the first bit of a frame
task automatic rx_frame_edge(frame_info_t frame, output longint taken);
  while (rx_taken_edge(frame.start_bit) < 0) @(posedge i_clk);
  taken = rx_taken_edge(frame.start_bit);
endtask

task automatic rx_wait_applied(string what, longint not_before, output longint applied);
  logic   [31:0] irq;
  longint        deadline;
  deadline = now() + frames_to_cycles(2.0, test_mode);
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_RX_CFG_REJECTED]) $fatal(1, "%s: rejected (IRQ_STATUS 0x%08h)", what, irq);
    if (now() > deadline) $fatal(1, "%s: not applied within two frames", what);
  end while (!irq[IRQ_RX_CFG_APPLIED]);
  applied = now();
  if (applied <= not_before)
    $fatal(
        1, "%s: applied by edge %0d, before the frame start at edge %0d", what, applied, not_before
    );
endtask

task automatic test_rx_cfg_traffic(real error_rate);
  logic        [31:0] cfg_same;
  logic        [31:0] passes_same;
  logic        [31:0] cfg_window;
  logic        [31:0] passes_window;
  logic        [31:0] status;
  logic        [31:0] irq;
  longint             frame_edge;
  longint             next_edge;
  longint             applied;
  int                 index;
  mode_t              next_mode;
  frame_info_t        frame;

  if (ENGINES != 64) $fatal(1, "rx_cfg_traffic needs the receive sets of 64 engines");
  rx_dump.record("rx_initial_active", 64'(RX_CFG_RESET));
  rx_dump.record("rx_initial_passes", 64'(RX_PASSES_RESET));
  rx_loopback_start(0, 0, error_rate);
  if (rx_dump.model_only) sink.check = SINK_NONE;
  wait_segment_frames(monitor.segment_frames + 8);

  // same W, one pass at m = 256 and another tolerance, in the middle of a frame
  cfg_same         = RX_CFG_RESET;
  cfg_same[15:12]  = 4'd5;
  passes_same      = RX_PASSES_RESET;
  passes_same[3:0] = 4'd1;
  frame            = monitor.last_frame;
  rx_frame_edge(frame, frame_edge);
  while (now() < frame_edge + longint'(frame_cycles(test_mode) / 2.0)) @(posedge i_clk);
  rx_commit_logged(cfg_same, passes_same);
  reg_expect(REG_STATUS, 32'h1 << STATUS_RX_COMMIT_PENDING,
             32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
  reg_expect(REG_RX_ACTIVE, RX_CFG_RESET);
  index = frame.index + 1;
  while (monitor.segment_frames <= index) @(posedge i_clk);
  rx_frame_edge(monitor.frames[segment_first_frame()+index], next_edge);
  rx_wait_applied("same W", next_edge, applied);
  if (applied > next_edge + longint'(RX_APPLY_CYCLES + RX_POLL_CYCLES))
    $fatal(1, "same W: applied by edge %0d, frame start at edge %0d", applied, next_edge);
  reg_expect(REG_RX_ACTIVE, cfg_same);
  reg_expect(REG_RX_PASSES_ACTIVE, passes_same);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
  $display("rx_cfg_traffic: same-W set committed at edge %0d, frame start at %0d, applied by %0d",
           frame_edge + longint'(frame_cycles(test_mode) / 2.0), next_edge, applied);
  wait_segment_frames(monitor.segment_frames + 8);

  // W = 5 waits for an empty window
  cfg_window      = RX_CFG_RESET;
  cfg_window[3:0] = 4'd5;
  passes_window   = limit_passes_field(5);
  frame           = monitor.last_frame;
  rx_frame_edge(frame, frame_edge);
  while (now() < frame_edge + longint'(frame_cycles(test_mode) / 2.0)) @(posedge i_clk);
  rx_commit_logged(cfg_window, passes_window);
  wait_segment_frames(monitor.segment_frames + 4);
  reg_expect(REG_STATUS, 32'h1 << STATUS_RX_CFG_WAIT, 32'h1 << STATUS_RX_CFG_WAIT);
  reg_expect(REG_RX_ACTIVE, cfg_same);
  reg_expect(REG_RX_PASSES_ACTIVE, passes_same);
  reg_read(REG_IRQ_STATUS, irq);
  if (irq[IRQ_RX_CFG_APPLIED] || irq[IRQ_RX_CFG_REJECTED])
    $fatal(1, "W change: IRQ_STATUS 0x%08h while the window is not empty", irq);

  // a t change at the same m empties the window at the first frame of the new mode
  next_mode       = test_mode;
  next_mode.t_sel = t_sel_e'((int'(test_mode.t_sel) + 2) % 3);
  tx_commit(next_mode, 1'b0, 32'h0);
  while (!(monitor.have_last && monitor.last_frame.drain == 0 && monitor.last_frame.mode == next_mode))
    @(posedge i_clk);
  frame = monitor.last_frame;
  rx_frame_edge(frame, next_edge);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_RX_CFG_WAIT] && now() <= next_edge)
    $fatal(1, "W change: RX_CFG_WAIT clear at edge %0d, before the first new frame", now());
  rx_wait_applied("W change", next_edge, applied);
  if (applied > next_edge + longint'(RX_APPLY_CYCLES + RX_POLL_CYCLES))
    $fatal(1, "W change: applied by edge %0d, first new frame at edge %0d", applied, next_edge);
  reg_expect(REG_RX_ACTIVE, cfg_window);
  reg_expect(REG_RX_PASSES_ACTIVE, passes_window);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_CFG_WAIT | 32'h1 << STATUS_RX_COMMIT_PENDING);
  $display("rx_cfg_traffic: W = 5 applied by edge %0d, first frame of mode 0x%02h at %0d", applied,
           next_mode, next_edge);

  rx_dump.record("rx_commits", 64'(rx_commit_count));
  wait_segment_frames(monitor.segment_frames + 12);
  rx_wait_delivered();
  result("rx_words", $sformatf("%0d", sink.received));
  finish_tx();
endtask

// BUILD IDENTIFICATION
// Writes of all ones, of zero and of each byte alone complete without pslverr and leave the value.
task automatic check_build_id(logic [31:0] expected);
  reg_expect(REG_BUILD_ID, expected);
  reg_write(REG_BUILD_ID, 32'hFFFF_FFFF);
  reg_expect(REG_BUILD_ID, expected);
  reg_write(REG_BUILD_ID, 32'h0);
  reg_expect(REG_BUILD_ID, expected);
  for (int b = 0; b < 4; b++) begin
    reg_write(REG_BUILD_ID, ~expected, 4'(1 << b));
    reg_expect(REG_BUILD_ID, expected);
  end
endtask
