// TEST: SD_REGS_RESET
// Reset values of the SD build, an HD mode rejected at the commit, the SD overhead carried in a
// loopback, and an i_rst_n in mid-traffic with an APB read that starts in the first cycle after
// it.
task automatic check_reset_values();
  reg_expect(REG_ID, ID_SD);
  reg_expect(REG_CTRL, 32'h0);
  reg_expect(REG_STATUS, 32'(MODE_RESET_SD) << STATUS_TX_MODE_LSB, ~STATUS_RX_MODE_MASK);
  reg_expect(REG_IRQ_STATUS, 32'h0);
  reg_expect(REG_IRQ_ENABLE, 32'h0);
  reg_expect(REG_TX_CFG, TX_CFG_RESET_SD);
  reg_expect(REG_TX_OH_USER, 32'h0);
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD);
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

task automatic test_regs_reset();
  localparam logic [31:0] USER = 32'hCAFE_5D01;
  localparam real DECODE_FRAMES = 5.0;  // past the latency limit of 3 T + 256
  logic [11:0] unmapped[$] = '{
      12'h001,
      12'h014,
      12'h04C,
      12'h054,
      12'h064,
      12'h0FC,
      12'h180,
      12'hFFC
  };
  logic [31:0] irq;
  logic [31:0] status;

  check_reset_values();
  check_build_id(BUILD_ID_SD);
  foreach (unmapped[i]) reg_expect_unmapped(unmapped[i]);

  // an HD mode is rejected and nothing is pending
  reg_write(REG_TX_CFG, 32'(MODE_RESET));
  reg_write(REG_TX_COMMIT, 32'h1);
  wait_cycles(2);
  reg_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_TX_CFG_REJECTED] || irq[IRQ_TX_CFG_APPLIED])
    $fatal(1, "IRQ_STATUS 0x%08h after committing HD mode 0x%02h", irq, MODE_RESET);
  reg_expect(REG_TX_CFG, 32'(MODE_RESET));
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_TX_COMMIT_PENDING);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  reg_expect(REG_IRQ_STATUS, 32'h0);

  // the SD mode with a user word applies at a frame boundary and comes back in the overhead
  reg_write(REG_TX_CFG, TX_CFG_RESET_SD);
  reg_write(REG_TX_OH_USER, USER);
  reg_write(REG_TX_COMMIT, 32'h1);
  loopback_start();
  run_frames(3.0 + DECODE_FRAMES);
  reg_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_TX_CFG_APPLIED] || irq[IRQ_TX_CFG_REJECTED] || !irq[IRQ_SYNC] || irq[IRQ_LOF])
    $fatal(1, "IRQ_STATUS 0x%08h in an SD loopback", irq);
  reg_read(REG_STATUS, status);
  if (status[STATUS_TX_MODE_LSB+:6] != 6'(MODE_RESET_SD) ||
      status[STATUS_RX_MODE_LSB+:6] != 6'(MODE_RESET_SD) || !status[STATUS_RX_MODE_VALID])
    $fatal(1, "STATUS 0x%08h in an SD loopback", status);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD);
  reg_expect(REG_RX_OH_USER, USER);
  reg_expect(REG_RX_OH_STATUS, 32'(MODE_RESET_SD) << 10, 32'h3F << 10);

  // reset in mid-traffic, then the same reset values
  while (!o_rx_tvalid) @(posedge i_clk);
  client.enable = 1'b0;
  sink.check    = SINK_NONE;
  apply_reset(RESET_CYCLES);
  check_reset_values();
  result("unmapped_addresses", $sformatf("%0d", unmapped.size()));
endtask

// TEST: SD_LOOPBACK
// The client runs at 200 Gb/s over the paced line for +frames frame periods, through the
// channel of +ebn0 (noiseless without it). The transmit side must take every word at once and
// never underrun. The receive output and counters are checked against the model afterwards.
task automatic test_loopback();
  longint          start_edge;
  longint          first_index;
  longint          last_index;
  longint          first_edge;
  longint          last_edge;
  longint          cycles;
  longint unsigned overruns;
  longint unsigned lof;
  longint unsigned value;
  real             sent_rate;
  real             received_rate;
  longint          arrival;
  longint          transit;
  longint          transit_max;
  longint          accept_cycles [$];

  loopback_start();
  start_edge  = now();
  first_index = client.accepted;
  run_frames(real'(frames));
  cycles = now() - start_edge;
  last_index = client.accepted - 1;
  sent_rate   = real'(last_index - first_index + 1) * real'(CLIENT_W) * CLOCK_HZ / real'(cycles) /
      1.0e9;
  loopback_finish();

  // Every word taken in the window must arrive within two frames (ingress FIFO and line) and
  // TRANSIT_MARGIN cycles (latency limit and egress spread). Arrivals are known by the index
  // in the word, so this needs the words compared.
  transit_max   = 0;
  accept_cycles = client.accept_cycle;
  if (sink.check != SINK_NONE) begin
    for (int index = int'(first_index); index <= int'(last_index); index++) begin
      arrival = sink.arrival_edge(longint'(index));
      if (arrival < 0) $fatal(1, "client word %0d never arrived", index);
      transit = arrival - accept_cycles[index];
      if (transit > transit_max) transit_max = transit;
    end
  end
  first_edge    = sink.arrival_edge(first_index);
  last_edge     = sink.arrival_edge(last_index);
  received_rate = 0.0;
  if (sink.check != SINK_NONE && last_edge > first_edge)
    received_rate = real'(last_index - first_index) * real'(CLIENT_W) * CLOCK_HZ /
        real'(last_edge - first_edge) / 1.0e9;
  if (transit_max > frames_to_cycles(2.0) + longint'(TRANSIT_MARGIN))
    $fatal(1, "a client word took %0d cycles from o_tx_tready to o_rx_tvalid", transit_max);

  if (client.ready_low_cycles != 0)
    $fatal(1, "o_tx_tready low for %0d cycles at 200 Gb/s", client.ready_low_cycles);
  if (line.underruns != 0) $fatal(1, "%0d transmit underrun cycles", line.underruns);
  snapshot();
  read_counter(CNT_SD_OVERRUN, overruns);
  read_counter(CNT_LOF, lof);
  if (overruns != 0 || lof != 0)
    $fatal(1, "%0d overruns and %0d losses of frame on a paced line", overruns, lof);
  if (!noisy) begin
    expect_counter(CNT_CORR_ONES, 0);
    expect_counter(CNT_CORR_ZEROS, 0);
    expect_counter(CNT_UNCORR, 0);
    expect_counter(CNT_HDR_ERR, 0);
    expect_counter(CNT_BIP_ERR, 0);
    if (sink.user_words != 0) $fatal(1, "%0d tuser words on a noiseless line", sink.user_words);
  end

  if (sent_rate < 199.0) $fatal(1, "%0.1f Gb/s taken over %0d cycles", sent_rate, cycles);
  read_counter(CNT_UNCORR, value);
  $display(
      "%s: %0.1f Gb/s taken over %0d frames of %0.1f cycles, %0.1f Gb/s from first to last word delivered, longest transit %0d cycles",
      test_name, sent_rate, frames, frame_cycles(), received_rate, transit_max);
  $display("%s: Eb/N0 %s, %0d uncorrectable blocks", test_name, noisy ? $sformatf
           ("%0.2f dB", ebn0_db) : "noiseless", value);
  result("tx_gbps", $sformatf("%0.2f", sent_rate));
  result("rx_gbps", $sformatf("%0.2f", received_rate));
  result("transit_max", $sformatf("%0d", transit_max));
endtask

// TEST: SD_LOCK
// Lock time counts from the edge that takes the word completing the first whole alignment word
// received after RX_SRST ends.
task automatic test_lock();
  int            offsets         [$] = '{0, 1, 63, 64, 320, 576, 577, 639};
  longint        release_edge;
  longint        release_samples;
  longint        first_word;
  longint        word_edge;
  longint        lock_edge;
  longint        limit;
  real           lock_frames;
  real           lock_max;
  logic   [31:0] status;
  int            rotation_code;

  line.loopback = 1'b1;
  line.hold     = 1'b0;
  client.enable = 1'b1;
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_SYNC);
  lock_max = 0.0;
  limit    = frames_to_cycles(6.0);

  for (int turn = 0; turn < 2; turn++) begin
    foreach (offsets[i]) begin
      reg_write(REG_CTRL, ctrl_value | 32'h2);
      line.invert = turn != 0;
      line.restart(offsets[i]);
      while (!line.restart_done) @(posedge i_clk);
      reg_write(REG_IRQ_STATUS, IRQ_MASK);
      wait_cycles(2);
      if (o_irq) $fatal(1, "o_irq high after clearing IRQ_STATUS");

      reg_write(REG_CTRL, ctrl_value & ~32'h2);
      release_edge    = now();
      release_samples = line.rx_samples;
      first_word      = line.restart_frame_sample;
      while (first_word < release_samples) first_word += FRAME_SAMPLES;
      while (!o_irq) begin
        if (now() > release_edge + limit)
          $fatal(
              1,
              "no lock at rotation %0d offset %0d within %0d cycles",
              turn * 180,
              offsets[i],
              limit
          );
        @(posedge i_clk);
      end
      lock_edge = now();
      word_edge = line.sample_edge(first_word + longint'(ALIGN_W) - 1);
      if (word_edge < 0) $fatal(1, "lock before the first alignment word was received");
      lock_frames = real'(lock_edge - word_edge) / frame_cycles();
      if (lock_frames > lock_max) lock_max = lock_frames;
      reg_read(REG_STATUS, status);
      rotation_code = turn * 2;
      $display("sd_lock: rotation %0d offset %0d: lock %0d cycles after release, %0.2f frames",
               turn * 180, offsets[i], lock_edge - release_edge, lock_frames);
      if (status[STATUS_RX_STATE_LSB+:2] != ALIGN_SYNC ||
          status[STATUS_RX_ROTATION_LSB+:2] != 2'(rotation_code))
        $fatal(1, "STATUS 0x%08h after lock at rotation %0d", status, turn * 180);
      if (lock_frames > real'(LOCK_FRAMES_MAX))
        $fatal(
            1,
            "lock took %0.2f frames at rotation %0d offset %0d",
            lock_frames,
            turn * 180,
            offsets[i]
        );
    end
  end
  snapshot();
  expect_counter(CNT_LOF, 0);
  $display("sd_lock: longest lock %0.2f frames", lock_max);
  result("lock_max_frames", $sformatf("%0.3f", lock_max));
endtask

// TEST: SD_OVERRUN
// The line runs at full rate for a few frames, so frame starts come closer than 124 cycles. The
// model names the overrun frames and their undecoded output.
task automatic test_overrun();
  localparam real BURST_FRAMES = 3.0;
  logic            [31:0] irq;
  longint unsigned        overruns;
  loopback_start();
  run_frames(4.0);
  line.set_pace(1, 1);
  wait_cycles(int'(frames_to_cycles(BURST_FRAMES)));
  line.set_pace(pace_step, pace_period);
  run_frames(real'(frames));
  loopback_finish();
  if (line.underruns != 0) $fatal(1, "%0d transmit underrun cycles", line.underruns);
  snapshot();
  read_counter(CNT_SD_OVERRUN, overruns);
  reg_read(REG_IRQ_STATUS, irq);
  if (overruns == 0 || !irq[IRQ_SD_OVERRUN])
    $fatal(1, "CNT_SD_OVERRUN %0d and IRQ_STATUS 0x%08h after a full-rate burst", overruns, irq);
  $display("sd_overrun: %0d overruns in a burst of %0.1f frames", overruns, BURST_FRAMES);
  result("overruns", $sformatf("%0d", overruns));
endtask

// TEST: SD_OVERRUN_LONG
// +burst frame starts at full line rate, one every 102 or 103 cycles, then +frames frame periods
// at the 200 Gb/s pace. With +burst_entry=start the line speeds up from the word holding a frame
// start, so two decoded blocks are followed by a frame start 102 or 103 cycles later, which holds
// the next tick back the most. With +burst_entry=middle it speeds up half way through a frame. The pace comes back half way through a frame, so the frame start after it comes about
// 114 cycles after the one before and is an overrun as well. The model checks every block, mark
// and counter and the fixed latency of every block, passed or decoded. On a noiseless line every
// client word taken must also arrive, the words of passed blocks marked.
task automatic pace_in_frame(int step, int period, longint from_sample);
  longint deadline;
  deadline = now() + frames_to_cycles(2.0);
  while (tx_stream_bits < WORD_SAMPLES || tx_stream_bits % FRAME_SAMPLES < from_sample ||
         tx_stream_bits % FRAME_SAMPLES >= from_sample + WORD_SAMPLES) begin
    if (now() > deadline)
      $fatal(1, "transmit stream did not reach sample %0d of a frame", from_sample);
    @(posedge i_clk);
  end
  line.set_pace(step, period);
endtask

task automatic test_overrun_long();
  int                     burst;
  string                  entry;
  longint                 burst_end;
  longint                 deadline;
  longint                 next_read;
  logic            [31:0] irq;
  logic            [31:0] value;
  longint unsigned        overruns;
  longint unsigned        blocks;
  if (!$value$plusargs("burst=%d", burst)) burst = 20;
  if (!$value$plusargs("burst_entry=%s", entry)) entry = "start";
  if (entry != "start" && entry != "middle") $fatal(1, "+burst_entry=%s", entry);
  loopback_start();
  if (sink.check != SINK_NONE) sink.allow_loss = 1'b1;
  run_frames(4.0);
  snapshot();
  read_counter(CNT_SD_OVERRUN, overruns);
  if (overruns != 0) $fatal(1, "%0d overruns before the burst", overruns);

  // burst, with LATENCY read about once a frame
  // the word after the last one moved holds a frame start
  pace_in_frame(1, 1, entry == "start" ? FRAME_SAMPLES - WORD_SAMPLES : FRAME_SAMPLES / 2);
  burst_end = tx_stream_bits + longint'(burst) * FRAME_SAMPLES;
  deadline  = now() + longint'(burst + 2) * (FRAME_SAMPLES / WORD_SAMPLES + 1);
  next_read = now();
  while (tx_stream_bits < burst_end) begin
    if (now() > deadline) $fatal(1, "%0d frames at full rate took too long", burst);
    if (now() >= next_read) begin
      reg_read(REG_LATENCY, value);
      rx_dump.latency_read(value);
      latency_reads++;
      next_read = now() + 100;
    end
    @(posedge i_clk);
  end
  pace_in_frame(pace_step, pace_period, FRAME_SAMPLES / 2);
  run_frames(real'(frames));
  loopback_finish();

  if (line.underruns != 0) $fatal(1, "%0d transmit underrun cycles", line.underruns);
  if (client.ready_low_cycles != 0)
    $fatal(1, "o_tx_tready low for %0d cycles around a full-rate burst", client.ready_low_cycles);
  snapshot();
  read_counter(CNT_SD_OVERRUN, overruns);
  read_counter(CNT_RX_FRAMES, blocks);
  reg_read(REG_IRQ_STATUS, irq);
  if (overruns < longint'(burst) || !irq[IRQ_SD_OVERRUN])
    $fatal(
        1,
        "CNT_SD_OVERRUN %0d and IRQ_STATUS 0x%08h after %0d frames at full rate",
        overruns,
        irq,
        burst
    );
  if (sink.check != SINK_NONE) begin
    if (sink.received != client.accepted || sink.skipped != sink.user_words || sink.user_words == 0)
      $fatal(
          1,
          "%0d client words taken, %0d delivered, %0d marked, %0d passed over unmarked",
          client.accepted,
          sink.received,
          sink.user_words,
          sink.skipped
      );
  end
  $display(
      "sd_overrun_long: %0d overruns in a burst of %0d frames, %0d blocks output, %0d words marked",
      overruns, burst, blocks, sink.user_words);
  result("overruns", $sformatf("%0d", overruns));
  result("marked_words", $sformatf("%0d", sink.user_words));
endtask

// TEST: SD_LOSS
// A slip of three samples after a few frames moves every later alignment word, so the fifth bad
// word is a loss of frame while blocks are still in the decoder, and the receiver relocks.
task automatic test_loss();
  localparam int SLIP_SAMPLES = -3;
  logic   [31:0] irq;
  longint        deadline;
  longint        slip_edge;
  loopback_start();
  sink.allow_loss = 1'b1;
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  run_frames(6.0);
  line.slip(SLIP_SAMPLES);
  slip_edge = now();
  deadline  = now() + frames_to_cycles(8.0);
  do begin
    if (now() > deadline) $fatal(1, "no loss of frame after a slip of %0d samples", SLIP_SAMPLES);
    wait_cycles(16);
    reg_read(REG_IRQ_STATUS, irq);
  end while (!irq[IRQ_LOF]);
  $display("sd_loss: loss of frame %0d cycles after the slip", now() - slip_edge);
  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  run_frames(real'(frames));
  loopback_finish();
  snapshot();
  expect_counter(CNT_LOF, 1);
  result("loss_cycles", $sformatf("%0d", now() - slip_edge));
endtask

// TEST: SD_SRST
// RX_SRST under traffic, with blocks in the decoder. The first cycle after the release carries an
// APB read of STATUS and a client word. The dump restarts at the release, so the model checks
// everything after it, with the counters taken relative to a snapshot in the hold.
task automatic test_srst();
  logic            [31:0] status;
  longint unsigned        value;
  longint                 received;
  bit                     first_valid;
  bit                     first_ready;
  bit                     first_setup;
  loopback_start();
  sink.allow_loss = 1'b1;
  run_frames(6.0);
  while (!o_rx_tvalid) @(posedge i_clk);

  reg_write(REG_CTRL, ctrl_value | 32'h2);
  rx_dump.restart("after_srst");
  snapshot();
  for (cnt_index_e index = index.first();; index = index.next()) begin
    read_counter(index, value);
    counter_base[index] = value;
    if (index == index.last()) break;
  end
  received = sink.received;
  wait_cycles(int'(frame_cycles()));
  if (sink.received != received) $fatal(1, "client words during the RX soft reset");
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

  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  run_frames(real'(frames));
  loopback_finish();
  if (sink.received == received) $fatal(1, "no word delivered after the RX soft reset");
  snapshot();
  expect_counter(CNT_LOF, counter_base[CNT_LOF]);
endtask

// FIRST CYCLE AFTER A RESET
// Samples the APB setup phase and the client handshake in the first cycle after a release, while
// the calling thread starts an APB read.
bit first_setup;
bit first_valid;
bit first_ready;
longint first_word;  // index carried by the client word offered in that cycle

task automatic sample_first_cycle();
  @(posedge i_clk);
  first_setup = i_psel && !i_penable;
  first_valid = i_tx_tvalid;
  first_ready = o_tx_tready;
  first_word  = longint'(i_tx_tdata[31:0]);
endtask

task automatic expect_first_cycle(string what, bit ready_required);
  $display("%s: first cycle after the release: APB setup %0d, tvalid %0d, tready %0d", test_name,
           first_setup, first_valid, first_ready);
  if (!first_setup || !first_valid || (ready_required && !first_ready))
    $fatal(
        1,
        "first cycle after %s: APB setup %0d, tvalid %0d, tready %0d",
        what,
        first_setup,
        first_valid,
        first_ready
    );
endtask

// Waits until a client word taken after a reset has come out of the receiver.
task automatic wait_word_delivered(longint index, longint limit);
  longint deadline;
  deadline = now() + limit;
  while (sink.arrival_edge(
      index
  ) < 0) begin
    if (now() > deadline) $fatal(1, "client word %0d never arrived", index);
    @(posedge i_clk);
  end
endtask

// The transmit line after the release goes to the model with the client word that the test
// offered first, and the cycle after the release in which it was taken when the test knows it.
// No TX_COMMIT follows the reset, so every frame carries the reset value of TX_OH_USER.
task automatic tx_dump_finish(longint word, int taken_cycle);
  tx_dump.note("first_word", $sformatf("%0d", word));
  if (taken_cycle != 0) tx_dump.note("first_word_cycle", $sformatf("%0d", taken_cycle));
  tx_dump.note("user", "0");
  tx_dump.note("clean_line", $sformatf("%0d", !noisy));
  tx_dump.finish();
endtask

// TEST: SD_RST_POR
// i_rst_n in mid-traffic on a noiseless loopback. The first cycle after the release carries the
// setup phase of an APB read, and the second its access phase and a client word. The receiver
// relocks on the new transmit chain. The first frame of that chain is the hunt frame, which never
// reaches the client, so delivery starts at most one frame of payload slots after the first word
// taken, and every word from there on arrives in order.
task automatic test_rst_por();
  localparam longint DELIVERED_WORDS = 200;
  longint first_delivered;
  loopback_start();
  run_frames(6.0);
  while (!o_rx_tvalid) @(posedge i_clk);
  wait_cycles($urandom_range(int'(frame_cycles()), 1));

  sink.allow_loss = 1'b1;
  client.mode     = SOURCE_SATURATE;
  fork
    apply_reset(RESET_CYCLES);
    // i_rst_n rises after an edge, and the logic sees it at the next one, which is where the
    // client source raises tvalid.
    begin
      bit setup;
      wait (!i_rst_n);
      @(negedge i_clk);
      tx_dump.start({dump_dir, "/after_rst"});
      wait (i_rst_n);
      @(posedge i_clk);
      setup = i_psel && !i_penable;
      sample_first_cycle();
      first_setup = setup;
    end
  join
  client.mode = SOURCE_RATE;
  expect_first_cycle("i_rst_n", 1'b0);

  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  tx_dump.note("rx_sync_cycle", $sformatf("%0d", tx_dump.cycle));
  wait_word_delivered(first_word + SD_SLOTS, frames_to_cycles(8.0));
  wait_word_delivered(first_word + DELIVERED_WORDS, frames_to_cycles(12.0));
  first_delivered = first_word + SD_SLOTS;
  while (first_delivered > first_word && sink.arrival_edge(
      first_delivered - 1
  ) >= 0)
    first_delivered--;
  for (longint index = first_delivered; index <= first_word + DELIVERED_WORDS; index++) begin
    if (sink.arrival_edge(index) < 0)
      $fatal(
          1, "client word %0d never arrived, delivery started at word %0d", index, first_delivered
      );
  end
  $display("sd_rst_por: first word taken %0d, first delivered %0d", first_word, first_delivered);
  snapshot();
  expect_counter(CNT_LOF, 0);
  expect_counter(CNT_UNCORR, 0);
  tx_dump_finish(first_word, 0);
  result("first_cycle_tready", $sformatf("%0d", first_ready));
  result("hunt_frame_words", $sformatf("%0d", first_delivered - first_word));
endtask

// TEST: SD_RST_PULSE
// i_rst_n is low in exactly one cycle k in mid-traffic on the paced loopback, with the client
// always valid. The APB write of TX_OH_USER has its setup phase in cycle k, so its access phase
// and a client word are both attempted in cycle k + 1, the first cycle after the release. Each
// must complete in cycle k + 1 or k + 2, and the ports that carry transfers are low in cycles k
// and k + 1. The receive dump restarts at the release, so the model checks the relock and every
// later word, mark and counter.
localparam logic [31:0] PULSE_USER = 32'hA5C3_0F96;

task automatic test_rst_pulse();
  localparam int WAIT_FRAMES = 10;
  logic   error;
  int     client_cycle;
  int     apb_cycle;
  longint index;
  longint deadline;

  loopback_start();
  client.mode     = SOURCE_SATURATE;
  sink.allow_loss = 1'b1;
  run_frames(real'(WAIT_FRAMES));
  while (!o_rx_tvalid) @(posedge i_clk);
  wait_cycles($urandom_range(int'(frame_cycles()), 1));

  // The counts of the models restart at the falling edge of cycle k, once they have recorded
  // cycle k - 1.
  $display("%s: i_rst_n low in the cycle that ends at edge %0d, in frame %0d of the segment",
           test_name, now() + 1, tx_segment_frames());
  client.offer_in_reset = 1'b1;
  reset_watch.arm();
  i_rst_n <= 1'b0;
  fork
    apb.write(REG_TX_OH_USER, PULSE_USER, 4'hF, error);
    begin
      @(negedge i_clk);
      rx_dump.restart("after_rst");
      tx_dump.start({dump_dir, "/after_rst"});
      counter_base.delete();
      ctrl_value = '0;
      tx_held <= 1'b0;
      rx_held <= 1'b0;
      client.clear_counts();
      sink.clear_counts();
      line.underruns = 0;
      latency_reads  = 0;
      @(posedge i_clk);
      i_rst_n <= 1'b1;
    end
  join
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
  index        = longint'(reset_watch.tindex[1]);
  if (client_cycle == 0)
    $fatal(1, "client word %0d offered after i_rst_n was not taken by cycle k + 2", index);
  if (apb_cycle == 0 || error)
    $fatal(1, "APB write after i_rst_n: completed in cycle k + %0d, pslverr %0d", apb_cycle, error);
  $display("sd_rst_pulse: client word %0d taken in cycle k + %0d, APB write completed in k + %0d",
           index, client_cycle, apb_cycle);
  reg_expect(REG_TX_OH_USER, PULSE_USER);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD);

  // relock on the new chain
  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  tx_dump.note("rx_sync_cycle", $sformatf("%0d", tx_dump.cycle));
  run_frames(real'(frames));

  // The ingress FIFO is full, and 512 words take about ten frames at 55 slots a frame.
  client.enable = 1'b0;
  while (client.pending) @(posedge i_clk);
  deadline = now() + frames_to_cycles(real'(SETTLE_FRAMES) + 12.0);
  while (sink.expected_word.size() != 0) begin
    if (now() > deadline)
      $fatal(1, "%0d client words taken after i_rst_n still missing", sink.expected_word.size());
    @(posedge i_clk);
  end
  loopback_finish();
  if (sink.received == 0) $fatal(1, "no word delivered after i_rst_n");
  snapshot();
  expect_counter(CNT_LOF, 0);
  $display("sd_rst_pulse: %0d words received after i_rst_n, the first taken after it %s",
           sink.received, sink.arrival_edge(index) < 0 ? "not among them" : "among them");
  result("pulse_client_cycle", $sformatf("%0d", client_cycle));
  result("pulse_apb_cycle", $sformatf("%0d", apb_cycle));
  result("first_word_received", $sformatf("%0d", sink.arrival_edge(index) >= 0));
  tx_dump_finish(index, client_cycle);
endtask

// TEST: SD_TX_SRST
// TX_SRST in mid-traffic on a noiseless loopback. The line stream breaks, so the receiver loses
// the frame and relocks on the new chain. The first cycle after the release carries an APB read
// and a client word. The receiver keeps the old framing up to the fifth bad alignment word, so
// the words of the first frames after the release are lost on the way back, and the words from
// the relock on must arrive in order.
task automatic test_tx_srst();
  localparam longint DELIVERED_WORDS = 400;
  logic   [31:0] status;
  longint        compared;
  longint        deadline;
  longint        index;
  loopback_start();
  sink.allow_loss = 1'b1;
  run_frames(6.0);
  while (!o_rx_tvalid) @(posedge i_clk);
  wait_cycles($urandom_range(int'(frame_cycles()), 1));

  reg_write(REG_CTRL, ctrl_value | 32'h1);
  wait_cycles(int'(frame_cycles()));
  client.mode = SOURCE_SATURATE;
  reg_write(REG_CTRL, ctrl_value & ~32'h1);
  compared = sink.compared;
  fork
    reg_read(REG_STATUS, status);
    sample_first_cycle();
  join
  client.mode = SOURCE_RATE;
  expect_first_cycle("TX_SRST", 1'b1);

  // five bad alignment words, the relock and the decoder latency
  deadline = now() + frames_to_cycles(24.0);
  while (sink.compared < compared + DELIVERED_WORDS) begin
    if (now() > deadline)
      $fatal(1, "%0d words compared after the TX soft reset", sink.compared - compared);
    @(posedge i_clk);
  end
  index = first_word;
  while (sink.arrival_edge(index) < 0 && index < first_word + DELIVERED_WORDS) index++;
  if (sink.arrival_edge(index) < 0) $fatal(1, "no word taken after the TX soft reset arrived");
  wait_rx_sync(frames_to_cycles(1.0));
  $display("sd_tx_srst: %0d words compared after the release, the first taken after it is %0d",
           sink.compared - compared, index);
  run_frames(real'(frames));
  loopback_finish();
  result("tx_srst_first_word", $sformatf("%0d", first_word));
endtask

// TEST: SD_BURST_SRST
// A burst of frames at +burst_ebn0 leaves uncorrectable blocks in the decoder, and RX_SRST
// follows under traffic. The dump restarts at the release, and the model checks everything after
// it against counters taken relative to a snapshot in the hold.
task automatic test_burst_srst();
  localparam real BURST_FRAMES = 4.0;
  real                    burst_ebn0;
  longint unsigned        value;
  logic            [31:0] status;
  if (!$value$plusargs("burst_ebn0=%f", burst_ebn0)) burst_ebn0 = 3.0;
  loopback_start();
  sink.allow_loss = 1'b1;
  run_frames(6.0);
  line.set_channel(1'b1, burst_ebn0);
  run_frames(BURST_FRAMES);
  line.set_channel(noisy, ebn0_db);
  wait_cycles(int'(frame_cycles()));

  reg_write(REG_CTRL, ctrl_value | 32'h2);
  rx_dump.restart("after_srst");
  snapshot();
  for (cnt_index_e index = index.first();; index = index.next()) begin
    read_counter(index, value);
    counter_base[index] = value;
    if (index == index.last()) break;
  end
  if (counter_base[CNT_UNCORR] == 0)
    $fatal(1, "no uncorrectable block before the reset at %0.2f dB", burst_ebn0);
  wait_cycles(int'(frame_cycles()));
  client.mode = SOURCE_SATURATE;
  wait_cycles(2);
  reg_write(REG_CTRL, ctrl_value & ~32'h2);
  fork
    reg_read(REG_STATUS, status);
    sample_first_cycle();
  join
  client.mode = SOURCE_RATE;
  expect_first_cycle("RX_SRST", 1'b1);

  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  run_frames(real'(frames));
  loopback_finish();
  $display("sd_burst_srst: %0d uncorrectable blocks before the reset", counter_base[CNT_UNCORR]);
  result("uncorrectable_before_reset", $sformatf("%0d", counter_base[CNT_UNCORR]));
endtask

// TEST: SD_PRBS
// PRBS31 from the frame builder to the checker over the soft line. The checker must lock and count
// no error, and the model checks the delivered words and counters.
task automatic test_prbs();
  localparam logic [31:0] TX_CFG_PRBS = 32'h1 << 8;
  logic   [31:0] status;
  logic   [31:0] irq;
  longint        deadline;
  reg_write(REG_RX_CFG, RX_CFG_RESET | 32'h1 << RX_CFG_PRBS_CHK);
  reg_write(REG_RX_COMMIT, 32'h1);
  reg_write(REG_TX_CFG, TX_CFG_RESET_SD | TX_CFG_PRBS);
  reg_write(REG_TX_COMMIT, 32'h1);
  wait_cycles(2);
  reg_expect(REG_RX_ACTIVE, RX_CFG_RESET | 32'h1 << RX_CFG_PRBS_CHK);
  rx_dump.record("prbs_from_start", 1);
  loopback_start();
  client.enable = 1'b0;
  sink.check    = SINK_NONE;
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD | TX_CFG_PRBS);

  deadline = now() + frames_to_cycles(12.0);
  do begin
    if (now() > deadline) $fatal(1, "STATUS.PRBS_LOCK not set after 12 frames in sync");
    wait_cycles(16);
    reg_read(REG_STATUS, status);
  end while (!status[STATUS_PRBS_LOCK]);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  run_frames(real'(frames));
  reg_read(REG_IRQ_STATUS, irq);
  reg_read(REG_STATUS, status);
  if (irq[IRQ_PRBS_ERROR] || irq[IRQ_PRBS_LOSS] || !status[STATUS_PRBS_LOCK])
    $fatal(1, "IRQ_STATUS 0x%08h and STATUS 0x%08h after PRBS31 traffic", irq, status);
  loopback_finish();
  $display("sd_prbs: %0d PRBS31 words delivered without error", sink.received);
  result("prbs_words", $sformatf("%0d", sink.received));
endtask
