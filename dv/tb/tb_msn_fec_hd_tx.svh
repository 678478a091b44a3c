// Transmit tests of the top-level testbench.

// TEST: TX_MODES
task automatic test_tx_modes();
  mode_t order[$];
  int    drains;
  order.push_back(MODE_RESET);
  for (int i = 0; i < 15; i++) begin
    if (hd_mode(i) != MODE_RESET) order.push_back(hd_mode(i));
  end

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
      12'h01C,
      12'h04C,
      12'h054,
      12'h058,
      12'h05C,
      12'h064,
      12'h0FC,
      12'h180,
      12'hFFC
  };
  line.mode = READY_ALWAYS;
  check_reset_values();
  // a build with fewer engines reads its own count
  check_build_id({BUILD_ID_HD[31:16], 8'(ENGINES), BUILD_ID_HD[7:0]});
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
