// Receive tests of the top-level testbench.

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

// LATENCY READS
// With the receive dump on, LATENCY is read about twice a frame at points that move through the
// frame. Every read goes to the dump with its cycle, and check_dec.py compares it with the block
// output last before it.
localparam real LATENCY_READ_SPACING = 0.45;  // frame periods between reads

int latency_reads = 0;

task automatic rx_latency_read();
  logic [31:0] value;
  reg_read(REG_LATENCY, value);
  if (value[31:LATENCY_W] != 0) $fatal(1, "LATENCY reads 0x%08h, bits 31:16 are reserved", value);
  rx_dump.record($sformatf("latency_read%0d_cycle", latency_reads), 64'(rx_dump.cycle));
  rx_dump.record($sformatf("latency_read%0d_value", latency_reads), 64'(value));
  latency_reads++;
  rx_dump.record("latency_reads", 64'(latency_reads));
endtask

// TEST: RX_LOOPBACK
// Words must come out in order, none lost or duplicated. Optional channel errors and one bit
// slip. Across a slip the words of lost frames are skipped and words marked with tuser are not
// compared. The blocks damaged by a slip are decoded like any other, so corrections are not
// bounded by the channel errors there.
task automatic test_rx_loopback(int rotation, int offset, real error_rate, int slip_frames,
                                int slip_bits);
  logic            [31:0] status;
  longint unsigned        lof;
  longint unsigned        uncorrectable;
  longint unsigned        corrected_ones;
  longint unsigned        corrected_zeros;
  longint unsigned        drops;
  string                  name;
  int                     frames;
  int                     target;
  if (!$value$plusargs("frames=%d", frames)) frames = 30;
  rx_loopback_start(rotation, offset, error_rate);
  if (rx_dump.model_only) sink.check = SINK_NONE;
  sink.allow_loss = slip_bits != 0;
  if (slip_bits != 0) begin
    receiver.slip_bits  = slip_bits;
    receiver.slip_cycle = receiver.cycle + frames_to_cycles(real'(slip_frames), test_mode);
  end
  target = monitor.segment_frames + frames;
  if (rx_dump.enabled) begin
    while (monitor.segment_frames < target) begin
      rx_latency_read();
      wait_cycles(int'(LATENCY_READ_SPACING * frame_cycles(test_mode)));
    end
  end
  wait_segment_frames(target);
  rx_wait_delivered();
  if (rx_dump.model_only) wait_segment_frames(monitor.segment_frames + WINDOW_MAX + 2);
  if (rx_dump.enabled) rx_latency_read();

  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  read_counter(CNT_LOF, lof);
  read_counter(CNT_UNCORR, uncorrectable);
  read_counter(CNT_CORR_ONES, corrected_ones);
  read_counter(CNT_CORR_ZEROS, corrected_zeros);
  read_counter(CNT_DECODE_DROP, drops);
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
  if (error_rate == 0.0 && slip_bits == 0 && corrected_ones + corrected_zeros != 0)
    $fatal(1, "%0d corrections on an error-free line", corrected_ones + corrected_zeros);
  if (!rx_dump.model_only && slip_bits == 0 &&
      corrected_ones + corrected_zeros > longint'(receiver.errors_injected))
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
  $display("rx_loopback %s: %0d words compared, %0d skipped, %0d with tuser", name, sink.compared,
           sink.skipped, sink.user_words);
  $display("rx_loopback %s: %0d channel errors, %0d corrected ones, %0d corrected zeros", name,
           receiver.errors_injected, corrected_ones, corrected_zeros);
  $display("rx_loopback %s: %0d uncorrectable blocks, %0d decodes dropped", name, uncorrectable,
           drops);
  result("rx_words", $sformatf("%0d", sink.compared));
  result("rx_words_skipped", $sformatf("%0d", sink.skipped));
  if (rx_dump.enabled) result("latency_reads", $sformatf("%0d", latency_reads));
  finish_tx();
endtask

// TEST: RX_LATENCY
// Each frame with payload gives one sample, from the edge that takes the word holding a line
// bit of the frame to the edge of the frame's first client word. The first word sits in the
// first data slot, which moves with the payload count, so the fixed-latency rule compares
// frames whose first data slot is the same. LATENCY counts from the first bit of the block,
// which is frame bit 128, and is read shortly after each first word. The client runs at
// 400 Gb/s on a line without stalls, so neither FIFO may fill: tready never falls, every word
// arrives in order without tuser, and the frames carry what the client offered.
function automatic int first_data_slot(int count, int slots);
  for (int j = 0; j < slots; j++) if ((j + 1) * count / slots > j * count / slots) return j;
  return -1;
endfunction

function automatic longint rx_taken_edge(longint tx_bit);
  longint rx_bit;
  rx_bit = tx_bit - receiver.restart_tx_bits + longint'(receiver.restart_prepend);
  return (rx_bit >= 0) ? receiver.word_taken_edge(rx_bit / LINE_BITS) : -1;
endfunction

task automatic test_rx_latency(real error_rate);
  localparam int FRAMES = 24;
  logic            [31:0] active;
  logic            [31:0] latency_register;
  frame_info_t            frame;
  int                     index;
  int                     samples;
  int                     slot;
  longint                 word_index;
  longint                 frame_edge;
  longint                 block_edge;
  longint                 arrival;
  longint                 deadline;
  longint                 bound;
  longint                 latency;
  longint                 block_latency;
  longint                 by_slot          [int];
  int                     sample_mfi       [$];
  int                     sample_slot      [$];
  longint                 sample_latency   [$];
  longint                 sample_block     [$];
  longint                 sample_register  [$];
  int                     first_frame;
  longint                 offered;
  longint                 carried;
  longint                 cycles;
  longint unsigned        uncorrectable;
  longint                 order_base;
  bit                     model_checks;
  string                  name;

  name = mode_name(test_mode);
  rx_loopback_start(0, 0, error_rate);
  order_base = sink.received;

  // With line errors a block can leave marked uncorrectable, so the model is the check of every
  // word and mark, and a frame's first word is found by its place in the output.
  model_checks = rx_dump.model_only || (rx_dump.enabled && error_rate > 0.0);
  if (model_checks) sink.check = SINK_NONE;
  reg_read(REG_RX_ACTIVE, active);
  bound = longint'($floor(real'(active[3:0] + 1) * frame_cycles(test_mode))) +
      longint'(LATENCY_MARGIN);
  word_index = rx_first_index;
  index = segment_first_frame();
  samples = 0;
  first_frame = -1;

  while (samples < FRAMES) begin
    deadline = now() + frames_to_cycles(2.0, test_mode);
    while (index >= monitor.frames.size()) begin
      if (now() > deadline) $fatal(1, "no transmit frame for two frame periods");
      @(posedge i_clk);
    end
    frame = monitor.frames[index];
    index++;
    if (frame.count == 0) continue;
    if (first_frame < 0) first_frame = index - 1;

    while (rx_taken_edge(frame.start_bit + longint'(HDR_W)) < 0) @(posedge i_clk);
    frame_edge = rx_taken_edge(frame.start_bit);
    block_edge = rx_taken_edge(frame.start_bit + longint'(HDR_W));
    while (sink.order_edge(
        order_base + word_index - rx_first_index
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
    arrival       = sink.order_edge(order_base + word_index - rx_first_index);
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

  // rate over the sampled frames, which follow each other on the line
  while (index >= monitor.frames.size()) @(posedge i_clk);
  carried = 0;
  for (int i = first_frame; i < index; i++) carried += longint'(monitor.frames[i].count);
  cycles = monitor.frames[index].cycle - monitor.frames[first_frame].cycle;
  offered = client.accepted_between(monitor.frames[first_frame].cycle, monitor.frames[index].cycle);
  $display("rx_latency %s: %0d words offered and %0d carried in %0d frames over %0d cycles", name,
           offered, carried, index - first_frame, cycles);
  if (offered * client.rate_word < cycles * client.rate_step - longint'(client.rate_word) ||
      offered * client.rate_word > cycles * client.rate_step + longint'(client.rate_word))
    $fatal(1, "client offered %0d words in %0d cycles, below 400 Gb/s", offered, cycles);
  if (carried < offered - longint'(count_limit(
          test_mode
      )) || carried > offered + longint'(count_limit(
          test_mode
      )))
    $fatal(1, "frames carried %0d words while the client offered %0d", carried, offered);

  rx_wait_delivered();
  if (client.ready_low_cycles != 0)
    $fatal(1, "tready fell for %0d cycles at 400 Gb/s", client.ready_low_cycles);
  if (line.underruns != 0) $fatal(1, "%0d line underrun cycles", line.underruns);
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_LOF, 0);
  read_counter(CNT_UNCORR, uncorrectable);
  if (!model_checks && (uncorrectable != 0 || sink.user_words != 0 || sink.skipped != 0))
    $fatal(
        1,
        "%0d uncorrectable blocks, %0d tuser words, %0d words lost",
        uncorrectable,
        sink.user_words,
        sink.skipped
    );
  $display("rx_latency %s: %0d frames, bound %0d cycles, %0d channel errors", name, samples, bound,
           receiver.errors_injected);
  foreach (by_slot[i]) result($sformatf("latency_slot%0d", i), $sformatf("%0d", by_slot[i]));
  result("rate_words", $sformatf("%0d/%0d", offered, cycles));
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
  longint        release_bits;
  longint        first_word;
  longint        word_edge;
  longint        delivery_limit;
  logic   [31:0] active;
  int            block_words;
  int            blocks;
  real           frame_length;

  frame_length = frame_cycles(test_mode);
  rx_loopback_start(rotation, offset, 0.0);
  sink.allow_loss = 1'b1;
  wait_segment_frames(monitor.segment_frames + 4);

  // DELIVERY LIMIT
  // A block carries one frame period of client words at 400 Gb/s, up to the mode's count limit.
  // The last compared word leaves before the first word of the next block, which is out at most
  // (W+1) T + 256 after its frame starts. One frame is added to the lock time, because a
  // straddled presync word makes the frame after it the lock frame.
  reg_read(REG_RX_ACTIVE, active);
  block_words = RATE_STEP * int'($floor(frame_length)) / RATE_WORD;
  if (block_words > count_limit(test_mode)) block_words = count_limit(test_mode);
  blocks = int'((DELIVERED_WORDS + longint'(block_words) - 1) / longint'(block_words));
  delivery_limit = frames_to_cycles(real'(LOCK_FRAMES_MAX + 1 + blocks + int'(active[3:0]) + 1),
                                    test_mode) + longint'(LATENCY_MARGIN);

  skipped = sink.skipped;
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
        release_bits = receiver.delivered_bits;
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
    if (irq[IRQ_SYNC] || irq[IRQ_LOF]) $fatal(1, "IRQ_STATUS 0x%08h after the clearing write", irq);

    // relock and delivery from the new lock on
    wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);
    relock_cycles = now() - release_edge;
    if (relock_cycles > relock_max) relock_max = relock_cycles;
    reg_read(REG_IRQ_STATUS, irq);
    if (!irq[IRQ_SYNC] || irq[IRQ_LOF]) $fatal(1, "IRQ_STATUS 0x%08h after the relock", irq);
    first_word = receiver.restart_frame_bit;
    while (first_word < release_bits) first_word += frame_bits(test_mode);
    word_edge = release_edge + (first_word + ALIGN_BITS - release_bits + LINE_BITS - 1) / LINE_BITS;
    while (sink.compared < compared + DELIVERED_WORDS) begin
      if (now() > word_edge + delivery_limit)
        $fatal(
            1,
            "round %0d: %0d words within %0d cycles of the first alignment word after the release",
            round,
            sink.compared - compared,
            delivery_limit
        );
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

// MODE CHANGE WATCH
// While a case plays, STATUS and IRQ_STATUS are read every few cycles, and RX_MODE_CHANGE is
// cleared whenever it is found set, so every switch leaves the pair of read edges between which
// it was set. A set within a frame of RX_MODE_VALID rising comes from the first header after a
// lock, which is not a mode switch, and is counted apart.
localparam longint HEADER_DECISION_CYCLES = 13;  // D_H

longint mode_clear_edge = 0;  // last read that found RX_MODE_CHANGE clear
longint mode_valid_edge = -1;  // first read with RX_MODE_VALID set, -1 while the mode is unknown
int mode_learnt = 0;
longint switch_after[$];
longint switch_by[$];
logic [5:0] switch_mode[$];

task automatic rx_mode_poll(longint learn_cycles);
  logic   [31:0] status;
  logic   [31:0] irq;
  longint        read_edge;
  reg_read(REG_STATUS, status);
  if (!status[STATUS_RX_MODE_VALID]) mode_valid_edge = -1;
  else if (mode_valid_edge < 0) mode_valid_edge = now();
  reg_read(REG_IRQ_STATUS, irq);
  read_edge = now();
  if (irq[IRQ_RX_MODE_CHANGE]) begin
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_MODE_CHANGE);
    reg_read(REG_STATUS, status);
    if (mode_valid_edge < 0 || read_edge - mode_valid_edge <= learn_cycles) begin
      mode_learnt++;
    end else begin
      switch_after.push_back(mode_clear_edge);
      switch_by.push_back(read_edge);
      switch_mode.push_back(status[STATUS_RX_MODE_LSB+:6]);
      if (!status[STATUS_RX_MODE_VALID])
        $fatal(1, "STATUS 0x%08h after RX_MODE_CHANGE at edge %0d", status, read_edge);
    end
  end
  mode_clear_edge = read_edge;
endtask

function automatic void split_list(string text, ref string items[$]);
  int first;
  items.delete();
  first = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > first) items.push_back(text.substr(first, i - 1));
      first = i + 1;
    end
  end
endfunction

// Each switch must be set after the line word holding the first header bit of the first frame
// of the new mode is taken, and before the header decision of the frame after it.
task automatic rx_mode_check(string name, ref string keys[string]);
  string  words      [$];
  string  modes      [$];
  int     first_word;
  int     next_word;
  longint first_edge;
  longint next_edge;
  longint expected;
  expected = longint'(case_number(keys["expect_rx_mode_changes"]));
  foreach (switch_by[i])
    $display(
        "rx_case %s: RX_MODE_CHANGE %0d set between edges %0d and %0d, RX_MODE 0x%02h",
        name,
        i,
        switch_after[i],
        switch_by[i],
        switch_mode[i]
    );
  $display("rx_case %s: %0d switches, %0d RX_MODE_CHANGE at the first header after a lock", name,
           switch_by.size(), mode_learnt);
  if (longint'(switch_by.size()) != expected)
    $fatal(
        1,
        "case %s: RX_MODE_CHANGE set %0d times, expected %0d switches",
        name,
        switch_by.size(),
        expected
    );
  if (!keys.exists("expect_switch_words") || !keys.exists("expect_switch_modes"))
    $fatal(1, "case %s: expect_rx_mode_changes without expect_switch_words and _modes", name);
  split_list(keys["expect_switch_words"], words);
  split_list(keys["expect_switch_modes"], modes);
  if (longint'(words.size()) != expected || longint'(modes.size()) != expected)
    $fatal(
        1,
        "case %s: %0d switch words and %0d switch modes for %0d switches",
        name,
        words.size(),
        modes.size(),
        expected
    );
  foreach (words[i]) begin
    if ($sscanf(words[i], "%d:%d", first_word, next_word) != 2)
      $fatal(1, "case %s: switch words %s are not FIRST:NEXT", name, words[i]);
    first_edge = receiver.word_taken_edge(longint'(first_word));
    next_edge  = receiver.word_taken_edge(longint'(next_word));
    if (first_edge < 0 || next_edge < 0)
      $fatal(1, "case %s: line words %s were not all played", name, words[i]);
    if (switch_by[i] <= first_edge)
      $fatal(
          1,
          "case %s: switch %0d set by edge %0d, before line word %0d of the first new frame at edge %0d",
          name,
          i,
          switch_by[i],
          first_word,
          first_edge
      );
    if (switch_after[i] >= next_edge + HEADER_DECISION_CYCLES)
      $fatal(
          1,
          "case %s: switch %0d still clear at edge %0d, after the header decision of the next frame at edge %0d",
          name,
          i,
          switch_after[i],
          next_edge + HEADER_DECISION_CYCLES
      );
    if (switch_mode[i] != 6'(case_number(modes[i])))
      $fatal(
          1,
          "case %s: RX_MODE 0x%02h after switch %0d, expected %s",
          name,
          switch_mode[i],
          i,
          modes[i]
      );
  end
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
  string                  keys         [string];
  string                  key;
  string                  unchecked;
  longint                 deadline;
  longint                 learn_cycles;
  longint unsigned        value;
  logic            [31:0] status;
  bit                     watch;
  path = {cases_dir, "/", name};
  read_case_keys({path, "/case.txt"}, keys);
  rx_dump.record_text("case_dir", path);
  if (keys.exists("rx_cfg") && keys["rx_cfg"].substr(0, 11) != "reset values")
    $fatal(1, "case %s: receive configuration %s is not supported", name, keys["rx_cfg"]);
  sink.load_expected({path, "/rx_expect.hex"});
  sink.check = SINK_FILE;
  receiver.open_file({path, "/rx_line.hex"});
  line.mode = READY_ALWAYS;
  watch = keys.exists("expect_rx_mode_changes");
  if (watch) learn_cycles = frames_to_cycles(1.0, mode_t'(6'(case_number(keys["mode"]))));

  while (!receiver.file_done) begin
    if (watch) rx_mode_poll(learn_cycles);
    else @(posedge i_clk);
  end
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
    if (watch) rx_mode_poll(learn_cycles);
    else @(posedge i_clk);
  end
  deadline = now() + frames_to_cycles(2.0, MODE_RESET);
  while (now() < deadline) begin
    if (watch) rx_mode_poll(learn_cycles);
    else @(posedge i_clk);
  end
  if (watch) rx_mode_check(name, keys);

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
      ) && (!status[STATUS_RX_MODE_VALID] || longint'(status[STATUS_RX_MODE_LSB+:6]) != case_number(
          keys["expect_rx_mode"]
      )))
    $fatal(1, "case %s: STATUS 0x%08h, expected RX_MODE %s", name, status, keys["expect_rx_mode"]);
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
    if (watch && (k == "expect_rx_mode_changes" || k == "expect_switch_frames" ||
                  k == "expect_switch_words" || k == "expect_switch_modes"))
      continue;
    unchecked = {unchecked, " ", k};
  end
  if (unchecked.len() != 0)
    $display("rx_case %s: not checked by the testbench:%s", name, unchecked);
  $display("rx_case %s: %0d line words played, %0d client words compared", name,
           receiver.words_sent, sink.compared);
  result("rx_words", $sformatf("%0d", sink.compared));
  if (watch) result("rx_mode_changes", $sformatf("%0d", switch_by.size()));
  result("unchecked", unchecked);
  finish_tx();
endtask

// TEST: RX_MODE_LOOP
// The transmitter changes mode under traffic with a drain, and the line is looped back. The
// receiver must take the new mode from the agreeing countdown headers and change its frame length
// without a loss, while the client is held by tready for at most the drain. The decoder model
// checks every word, mark and counter from the dump.
task automatic mode_loop_wait(int frames, longint learn_cycles, ref longint next_read);
  int target;
  target = monitor.segment_frames + frames;
  while (monitor.segment_frames < target) begin
    if (now() >= next_read) begin
      rx_latency_read();
      next_read = now() + longint'(LATENCY_READ_SPACING * frame_cycles(monitor.last_frame.mode));
    end
    rx_mode_poll(learn_cycles);
  end
endtask

task automatic test_rx_mode_loop(real error_rate);
  mode_t                  next_mode;
  string                  mode_text;
  logic            [31:0] status;
  longint                 learn_cycles;
  longint                 next_read;
  longint                 first_edge;
  longint                 decision_edge;
  longint                 bound;
  longint unsigned        rx_frames;
  int                     first;
  int                     frames;

  if (!$value$plusargs("next_mode=%s", mode_text)) $fatal(1, "rx_mode_loop needs +next_mode=MODE");
  if (mode_text.substr(0, 1) == "0x") mode_text = mode_text.substr(2, mode_text.len() - 1);
  next_mode = mode_t'(6'(mode_text.atohex()));
  if (next_mode.code != CODE_HD || !mode_valid(next_mode) || next_mode == test_mode)
    $fatal(1, "+next_mode=%s is not another HD mode", mode_text);
  if (!rx_dump.enabled) $fatal(1, "rx_mode_loop needs +rx_dump, the model checks the output");
  if (!$value$plusargs("frames=%d", frames)) frames = 16;
  rx_loopback_start(0, 0, error_rate);
  if (rx_dump.model_only) sink.check = SINK_NONE;
  learn_cycles = frames_to_cycles(1.0, test_mode);
  next_read = now();
  mode_loop_wait(frames, learn_cycles, next_read);

  // drain and first frame of the new mode
  tx_commit(next_mode, 1'b0, 32'h0);
  while (!(monitor.have_last && monitor.last_frame.mode == next_mode)) begin
    if (now() >= next_read) begin
      rx_latency_read();
      next_read = now() + longint'(LATENCY_READ_SPACING * frame_cycles(test_mode));
    end
    rx_mode_poll(learn_cycles);
  end
  first = monitor.frames.size() - 1;
  if (!monitor.frames[first].chain_start || monitor.frames[first-1].drain != 1)
    $fatal(1, "first frame of mode 0x%02h without chain_start or drain 1 before it", next_mode);
  mode_loop_wait(frames, learn_cycles, next_read);
  rx_wait_delivered();
  if (rx_dump.model_only) mode_loop_wait(WINDOW_MAX + 2, learn_cycles, next_read);
  rx_latency_read();

  // one switch, between the first new header and the header decision of the frame after it
  first_edge = rx_taken_edge(monitor.frames[first].start_bit);
  decision_edge = rx_taken_edge(monitor.frames[first+1].start_bit + longint'(HDR_W) - 1) +
      HEADER_DECISION_CYCLES;
  foreach (switch_by[i])
    $display(
        "rx_mode_loop: RX_MODE_CHANGE %0d set between edges %0d and %0d, RX_MODE 0x%02h",
        i,
        switch_after[i],
        switch_by[i],
        switch_mode[i]
    );
  $display("rx_mode_loop: first frame of mode 0x%02h at edge %0d, next header decision at %0d",
           next_mode, first_edge, decision_edge);
  if (switch_by.size() != 1 || switch_mode[0] != 6'(next_mode))
    $fatal(
        1, "%0d switches of the receive mode, expected one to 0x%02h", switch_by.size(), next_mode
    );
  if (switch_by[0] <= first_edge || switch_after[0] >= decision_edge)
    $fatal(
        1,
        "RX_MODE_CHANGE set between edges %0d and %0d, outside %0d to %0d",
        switch_after[0],
        switch_by[0],
        first_edge,
        decision_edge
    );
  reg_read(REG_STATUS, status);
  if (status[STATUS_RX_STATE_LSB+:2] != ALIGN_SYNC || !status[STATUS_RX_MODE_VALID] ||
      status[STATUS_RX_MODE_LSB+:6] != 6'(next_mode))
    $fatal(1, "STATUS 0x%08h after the change to mode 0x%02h", status, next_mode);

  // client held for the drain at most, nothing lost on the line
  bound = longint'(real'(DRAIN_FRAMES) * frame_cycles(test_mode) + frame_cycles(next_mode)) +
      DRAIN_MARGIN;
  $display("rx_mode_loop: tready low %0d cycles, longest %0d (bound %0d)", client.ready_low_cycles,
           client.ready_low_run_max, bound);
  if (client.ready_low_run_max > bound)
    $fatal(1, "client held for %0d cycles, more than %0d", client.ready_low_run_max, bound);
  if (line.underruns != 0) $fatal(1, "%0d line underrun cycles", line.underruns);
  snapshot();
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_LOF, 0);
  read_counter(CNT_RX_FRAMES, rx_frames);
  if (!rx_dump.model_only && (sink.user_words != 0 || sink.skipped != 0))
    $fatal(1, "%0d tuser words, %0d words lost", sink.user_words, sink.skipped);
  $display("rx_mode_loop %s to %s: %0d words delivered, %0d blocks, %0d line errors", mode_name(
           test_mode), mode_name(next_mode), sink.received, rx_frames, receiver.errors_injected);
  result("rx_words", $sformatf("%0d", sink.received));
  result("tready_low_longest", $sformatf("%0d", client.ready_low_run_max));
  result("latency_reads", $sformatf("%0d", latency_reads));
  finish_tx();
endtask
