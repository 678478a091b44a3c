// Transmit frames, line errors, PRBS31 reference and register tests of the SD testbench.

// TRANSMIT FRAMES
// Frame heads on the transmit line, one segment per reset of the transmit path. A frame is
// recorded once its header and the overhead up to the user field have moved.
localparam int TX_HEAD_W = HDR_W + INFO_SEEN_W;
localparam int TX_PAIR_W = 2 * SD_LINE_SAMPLES;

logic [TX_PAIR_W-1:0] tx_window = '0;
logic [INFO_SEEN_W-1:0] tx_scrambler = scrambler_prefix();
longint tx_stream_bits = 0;
longint tx_frame_start = 0;
int tx_segment = 0;
int tx_segment_first = 0;  // index in tx_frames of the segment's first frame
longint tx_heads = 0;  // frame heads seen since the last i_rst_n
longint tx_word_edge[$];  // edge at which each word of the segment moved
frame_info_t tx_frames[$];

function automatic int tx_segment_frames();
  return tx_frames.size() - tx_segment_first;
endfunction

function automatic longint tx_start_edge(longint start_bit);
  int word;
  word = int'(start_bit / WORD_SAMPLES);
  return (word < tx_word_edge.size()) ? tx_word_edge[word] : -1;
endfunction

task automatic tx_check_frame(logic [TX_HEAD_W-1:0] head);
  frame_info_t                   frame;
  hdr_fields_t                   fields;
  logic        [INFO_SEEN_W-1:0] info;
  overhead_t                     overhead;
  logic        [            5:0] mode_bits;
  logic        [            5:0] next_bits;
  string                         where;
  where = $sformatf("transmit segment %0d frame %0d", tx_segment, tx_segment_frames());
  if (head[ALIGN_W-1:0] !== ALIGN_WORD)
    $fatal(1, "%s: alignment word %h", where, head[ALIGN_W-1:0]);
  fields = hdr_fields_t'(head[HDR_W-1-HDR_BCH_PAR_W-1:ALIGN_W]);
  if (head[HDR_W-2:HDR_W-1-HDR_BCH_PAR_W] !== header_parity_bits(head[ALIGN_W+:HDR_FIELD_W]))
    $fatal(1, "%s: header BCH parity", where);
  if (^head[HDR_W-1:ALIGN_W] !== 1'b0) $fatal(1, "%s: header even parity", where);
  info                = head[HDR_W+:INFO_SEEN_W] ^ tx_scrambler;
  overhead            = overhead_t'({{(OH_W - INFO_SEEN_W) {1'b0}}, info});
  mode_bits           = fields.mode;
  next_bits           = fields.next_mode;

  frame.segment       = tx_segment;
  frame.index         = tx_segment_frames();
  frame.start_bit     = tx_frame_start;
  frame.cycle         = now();
  frame.start_edge    = tx_start_edge(tx_frame_start);
  frame.mfi           = fields.mfi;
  frame.mode          = fields.mode;
  frame.chain_start   = fields.chain_start;
  frame.drain         = fields.drain;
  frame.next_mode     = fields.next_mode;
  frame.count         = int'(overhead.count);
  frame.prbs          = overhead.config_echo[6];
  frame.echo_mode     = overhead.config_echo[5:0];
  frame.user          = overhead.user;
  frame.remote_defect = overhead.remote_defect;

  // The SD transmitter has one mode, so it never drains and its chain starts only after a reset.
  if (fields.reserved != 0 || overhead.alarm_reserved != 0 || overhead.config_echo[7])
    $fatal(1, "%s: reserved header or overhead bits set", where);
  if (mode_bits != 6'(MODE_RESET_SD) || next_bits != 6'(MODE_RESET_SD) || frame.drain != 0 ||
      frame.echo_mode != 6'(MODE_RESET_SD))
    $fatal(
        1,
        "%s: mode %h, next_mode %h, drain %0d, echoed mode %h",
        where,
        mode_bits,
        next_bits,
        frame.drain,
        frame.echo_mode
    );
  if (frame.chain_start != (frame.index == 0))
    $fatal(1, "%s: chain_start %0d", where, frame.chain_start);
  if (frame.mfi != ((frame.index == 0) ? 8'd0 : tx_frames[$].mfi + 8'd1))
    $fatal(1, "%s: mfi %0d", where, frame.mfi);
  if (overhead.count_copy1 != overhead.count || overhead.count_copy2 != overhead.count)
    $fatal(
        1,
        "%s: payload count copies %0d %0d %0d",
        where,
        overhead.count,
        overhead.count_copy1,
        overhead.count_copy2
    );
  if (frame.count > SD_SLOTS || (frame.prbs && frame.count != SD_SLOTS))
    $fatal(1, "%s: payload count %0d with PRBS %0d", where, frame.count, frame.prbs);
  tx_frames.push_back(frame);
  tx_heads++;
endtask

always @(posedge i_clk) begin
  longint base;
  if (o_tx_line_valid && i_tx_line_ready && i_rst_n) begin
    tx_window = {o_tx_line_data, tx_window[TX_PAIR_W-1:SD_LINE_SAMPLES]};
    tx_stream_bits += WORD_SAMPLES;
    tx_word_edge.push_back(now());
    base = tx_stream_bits - longint'(TX_PAIR_W);
    while (tx_frame_start + longint'(TX_HEAD_W) <= tx_stream_bits) begin
      if (tx_frame_start < base) $fatal(1, "transmit frame tracker lost the frame start");
      tx_check_frame(tx_window[int'(tx_frame_start-base)+:TX_HEAD_W]);
      tx_frame_start += FRAME_SAMPLES;
    end
  end

  // a held transmit path starts a new segment, as in the line model
  if (!i_rst_n || tx_held) begin
    if (tx_stream_bits != 0) begin
      tx_segment++;
      tx_segment_first = tx_frames.size();
    end
    tx_stream_bits = 0;
    tx_frame_start = 0;
    tx_window      = '0;
    tx_word_edge.delete();
  end
  if (!i_rst_n) tx_heads = 0;
end

task automatic wait_tx_frames(int count);
  longint deadline;
  deadline = now() + frames_to_cycles(real'(count) + 4.0) + 1000;
  while (tx_segment_frames() < count) begin
    if (now() > deadline) $fatal(1, "%0d transmit frames of %0d seen", tx_segment_frames(), count);
    @(posedge i_clk);
  end
endtask

// LINE ERRORS
// Errors are placed on receive samples by their position in the stream from the last line
// restart, where the transmit frames follow each other from line.restart_frame_sample on.
localparam int CODEWORD_SIDE = 6;
localparam int CODEWORD_WEIGHT = CODEWORD_SIDE * CODEWORD_SIDE;
localparam longint FLIP_MARGIN = 2 * WORD_SAMPLES;

// Rows and columns of a weight-36 product codeword: both index sets are the support of a
// weight-6 codeword of BCH(255,239), inside the information rows and columns, and every bit
// falls in a payload slot.
int codeword_rows[CODEWORD_SIDE] = '{6, 71, 94, 168, 199, 201};
int codeword_columns[CODEWORD_SIDE] = '{5, 65, 151, 158, 190, 193};

function automatic longint rx_frame_sample(longint frame);
  return line.restart_frame_sample + frame * FRAME_SAMPLES;
endfunction

// first frame whose samples have not entered the channel yet
function automatic longint rx_next_frame();
  longint distance;
  distance = line.next_position() + FLIP_MARGIN - line.restart_frame_sample;
  return (distance <= 0) ? 0 : (distance + FRAME_SAMPLES - 1) / FRAME_SAMPLES;
endfunction

// edge at which the word holding the first sample of a frame was taken, after waiting for it
task automatic rx_frame_edge(longint frame, output longint taken);
  longint deadline;
  deadline = now() + frames_to_cycles(real'(frame - rx_next_frame()) + 3.0) + 500;
  while (line.sample_edge(
      rx_frame_sample(frame)
  ) < 0) begin
    if (now() > deadline) $fatal(1, "receive frame %0d never arrived", frame);
    @(posedge i_clk);
  end
  taken = line.sample_edge(rx_frame_sample(frame));
endtask

task automatic flip_at(longint position);
  if (position < line.next_position())
    $fatal(1, "sample %0d has already entered the channel", position);
  line.flip_sample[position] = 1'b1;
endtask

// The decoder sees a valid block and passes the 36 errors on to the client.
task automatic flip_codeword(longint frame);
  foreach (codeword_rows[r])
    foreach (codeword_columns[c])
      flip_at(rx_frame_sample(frame
              ) + longint'(HDR_W + SD_N * codeword_rows[r] + codeword_columns[c]));
endtask

// four errors in the field word and its parity, so the header does not decode
task automatic flip_header(longint frame);
  for (int i = 0; i < 4; i++) flip_at(rx_frame_sample(frame) + longint'(ALIGN_W + 5 + 13 * i));
endtask

task automatic flip_alignment(longint frame, int errors);
  for (int i = 0; i < errors; i++) flip_at(rx_frame_sample(frame) + longint'(3 + 7 * i));
endtask

// four errors in each of four rows and columns, which the decoder model leaves uncorrectable
task automatic flip_square(longint frame);
  int rows[4] = '{10, 20, 30, 40};
  int columns[4] = '{3, 50, 100, 150};
  foreach (rows[r])
    foreach (columns[c])
      flip_at(rx_frame_sample(frame) + longint'(HDR_W + SD_N * rows[r] + columns[c]));
endtask

// A fifth of the samples of rows 2 to 235 inverted. No block decodes, every payload word is
// hit, and the header and the payload count stay intact.
task automatic flip_garbage(longint frame);
  longint first;
  first = rx_frame_sample(frame) + longint'(HDR_W);
  for (int row = 2; row <= 235; row++)
    for (int column = 0; column < SD_N; column++)
      if ($urandom_range(4) == 0) flip_at(first + longint'(SD_N * row + column));
endtask

// PRBS31 REFERENCE
// Checks every client word once enabled, with the lock and reload rules of the checker.
localparam int PRBS_LOSS_RUN = 64;  // consecutive errored words that force a reload

bit                    prbs_ref_on = 1'b0;
bit                    prbs_ref_loaded = 1'b0;
bit                    prbs_ref_lock = 1'b0;
logic   [PRBS_LEN-1:0] prbs_ref_state;  // bit 0 is the oldest of the last 31 sequence bits
int                    prbs_ref_run = 0;
longint                prbs_ref_errors = 0;
longint                prbs_ref_losses = 0;
longint                prbs_ref_checked = 0;
longint                prbs_ref_error_words = 0;
int                    prbs_ref_clean = 0;  // checked words without mismatch in a row

// The prediction is written out here, as in the HD testbench, because Verilator 5.052 got it
// wrong through a function with an inout state argument.
always @(posedge i_clk) begin
  logic [CLIENT_W-1:0] predicted;
  logic [PRBS_LEN-1:0] state;
  logic                next_bit;
  int                  mismatches;
  if (!i_rst_n || rx_held) begin
    prbs_ref_loaded = 1'b0;
    prbs_ref_lock   = 1'b0;
    prbs_ref_run    = 0;
    prbs_ref_clean  = 0;
  end else if (prbs_ref_on && o_rx_tvalid) begin
    if (!prbs_ref_loaded) begin
      prbs_ref_state  = o_rx_tdata[CLIENT_W-1-:PRBS_LEN];
      prbs_ref_loaded = 1'b1;
    end else begin
      state = prbs_ref_state;
      for (int b = 0; b < CLIENT_W; b++) begin
        next_bit     = state[0] ^ state[PRBS_LEN-PRBS_TAP];
        predicted[b] = next_bit;
        state        = {next_bit, state[PRBS_LEN-1:1]};
      end
      prbs_ref_state = state;
      mismatches     = $countones(predicted ^ o_rx_tdata);
      prbs_ref_checked++;
      prbs_ref_errors += longint'(mismatches);
      if (mismatches == 0) begin
        prbs_ref_lock = 1'b1;
        prbs_ref_run  = 0;
        prbs_ref_clean++;
      end else begin
        prbs_ref_clean = 0;
        prbs_ref_error_words++;
        prbs_ref_run++;
        if (prbs_ref_run == PRBS_LOSS_RUN) begin
          if (prbs_ref_lock) prbs_ref_losses++;
          prbs_ref_lock   = 1'b0;
          prbs_ref_loaded = 1'b0;
          prbs_ref_run    = 0;
        end
      end
    end
  end
end

task automatic prbs_wait_lock(longint limit);
  longint deadline;
  deadline = now() + limit;
  while (!prbs_ref_lock) begin
    if (now() > deadline) $fatal(1, "PRBS reference not locked after %0d cycles", limit);
    @(posedge i_clk);
  end
  wait_cycles(16);
  reg_expect(REG_STATUS, 32'h1 << STATUS_PRBS_LOCK, 32'h1 << STATUS_PRBS_LOCK);
endtask

// two blocks of clean words after a disturbance of the stream
task automatic prbs_settle(longint limit);
  longint deadline;
  deadline = now() + limit;
  while (prbs_ref_clean < 2 * SD_SLOTS) begin
    if (now() > deadline) $fatal(1, "PRBS31 stream not clean within %0d cycles", limit);
    @(posedge i_clk);
  end
  reg_expect(REG_STATUS, 32'h1 << STATUS_PRBS_LOCK, 32'h1 << STATUS_PRBS_LOCK);
endtask

task automatic prbs_expect_count(string what, longint expected);
  longint unsigned count;
  wait_cycles(32);
  snapshot();
  read_counter(CNT_PRBS_ERR, count);
  if (count != longint'(expected) || prbs_ref_errors != expected)
    $fatal(
        1,
        "%s: CNT_PRBS_ERR %0d, reference checker %0d, expected %0d",
        what,
        count,
        prbs_ref_errors,
        expected
    );
endtask

// PRBS31 on both directions, the receive set applied before sync so that the checker takes every
// client word of the dump.
task automatic prbs_start();
  localparam logic [31:0] TX_CFG_PRBS = 32'h1 << 8;
  reg_write(REG_RX_CFG, RX_CFG_RESET | 32'h1 << RX_CFG_PRBS_CHK);
  reg_write(REG_RX_COMMIT, 32'h1);
  reg_write(REG_TX_CFG, TX_CFG_RESET_SD | TX_CFG_PRBS);
  reg_write(REG_TX_COMMIT, 32'h1);
  wait_cycles(2);
  reg_expect(REG_RX_ACTIVE, RX_CFG_RESET | 32'h1 << RX_CFG_PRBS_CHK);
  rx_dump.record("prbs_from_start", 1);
  prbs_ref_on = 1'b1;
  loopback_start();
  client.enable = 1'b0;
  sink.check    = SINK_NONE;
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD | TX_CFG_PRBS);
endtask

// Blocks whose every payload word has errors, enough for 64 errored words in a row.
task automatic prbs_garbage_burst(int blocks);
  longint first;
  first = rx_next_frame();
  for (int i = 0; i < blocks; i++) flip_garbage(first + longint'(i));
endtask

// TEST: SD_PRBS_ERR
// PRBS31 end to end over a noiseless line. Each flipped block carries a weight-36 product
// codeword, which the decoder takes as valid, so exactly 36 payload bits reach the checker in
// error. Then four blocks out of reach of the decoder force 64 errored words in a row, the
// checker reloads and locks again. The model checks the words and every counter.
task automatic test_prbs_err();
  localparam int FLIPPED_BLOCKS = 6;
  longint        frame;
  logic   [31:0] status;
  longint        losses;
  prbs_start();
  prbs_wait_lock(frames_to_cycles(12.0));
  wait_cycles(int'(frames_to_cycles(2.0)));
  prbs_expect_count("clean line", 0);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_PRBS_ERROR | 32'h1 << IRQ_PRBS_LOSS);

  // codewords in consecutive blocks
  frame = rx_next_frame();
  for (int i = 0; i < FLIPPED_BLOCKS; i++) flip_codeword(frame + longint'(i));
  run_frames(real'(FLIPPED_BLOCKS) + 6.0);
  if (line.flips_done != longint'(FLIPPED_BLOCKS * CODEWORD_WEIGHT))
    $fatal(1, "%0d of %0d flips placed", line.flips_done, FLIPPED_BLOCKS * CODEWORD_WEIGHT);
  prbs_expect_count("codeword flips", longint'(FLIPPED_BLOCKS * CODEWORD_WEIGHT));
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PRBS_ERROR,
             32'h1 << IRQ_PRBS_ERROR | 32'h1 << IRQ_PRBS_LOSS | 32'h1 << IRQ_UNCORRECTABLE);
  reg_expect(REG_STATUS, 32'h1 << STATUS_PRBS_LOCK, 32'h1 << STATUS_PRBS_LOCK);
  expect_counter(CNT_UNCORR, 0);
  expect_counter(CNT_CORR_ONES, 0);
  expect_counter(CNT_CORR_ZEROS, 0);
  $display("sd_prbs_err: %0d codeword errors in %0d blocks counted exactly", prbs_ref_errors,
           FLIPPED_BLOCKS);
  result("prbs_codeword_errors", $sformatf("%0d", prbs_ref_errors));

  // loss of lock and relock
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  losses = prbs_ref_losses;
  prbs_garbage_burst(4);
  run_frames(9.0);
  if (prbs_ref_losses != losses + 1)
    $fatal(1, "%0d reference losses of lock after the burst", prbs_ref_losses - losses);
  prbs_settle(frames_to_cycles(16.0));
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_PRBS_LOSS] || !status[IRQ_PRBS_ERROR] || status[IRQ_LOF])
    $fatal(1, "IRQ_STATUS 0x%08h after the burst", status);
  prbs_expect_count("burst", prbs_ref_errors);
  loopback_finish();
  $display("sd_prbs_err: %0d words checked, %0d errors, %0d losses of lock", prbs_ref_checked,
           prbs_ref_errors, prbs_ref_losses);
  result("prbs_words", $sformatf("%0d", prbs_ref_checked));
  result("prbs_errors", $sformatf("%0d", prbs_ref_errors));
endtask

// INTERRUPTS
logic   [31:0] irq_enable_value = '0;
longint        irq_rise_edge = -1;
longint        irq_fall_edge = -1;
logic          irq_level = 1'b0;

// o_irq is sampled before the edge like the client words
always @(posedge i_clk) begin
  if (o_irq && !irq_level) irq_rise_edge = now();
  if (!o_irq && irq_level) irq_fall_edge = now();
  irq_level = o_irq;
end

task automatic irq_enable(logic [31:0] value);
  reg_write(REG_IRQ_ENABLE, value);
  irq_enable_value = value & IRQ_MASK;
endtask

// The SD build never raises RX_MODE_CHANGE, and TX_UNDERRUN only after an underrun of the line.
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
  if (status[IRQ_RX_MODE_CHANGE] || (status[IRQ_TX_UNDERRUN] && line.underruns == 0))
    $fatal(1, "IRQ_STATUS 0x%08h: a mode change or an underrun that the line never saw", status);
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

// The block after the next one, so its errors are placed before it reaches the channel.
task automatic irq_flip_frame(output longint frame);
  frame = rx_next_frame() + 1;
endtask

task automatic irq_trigger(irq_index_e source, int round);
  logic   [31:0] cfg;
  logic   [31:0] status;
  longint        frame;
  longint        frame_limit;
  frame_limit = frames_to_cycles(3.0) + 256;
  case (source)
    IRQ_TX_CFG_APPLIED: begin
      reg_write(REG_TX_OH_USER, 32'h5D00_0000 | 32'(round));
      reg_write(REG_TX_COMMIT, 32'h1);
      irq_wait_set(source, frame_limit);
    end
    IRQ_TX_CFG_REJECTED: begin
      reg_read(REG_TX_CFG, cfg);
      reg_write(REG_TX_CFG, 32'(MODE_RESET));
      reg_write(REG_TX_COMMIT, 32'h1);
      reg_write(REG_TX_CFG, cfg);
      irq_wait_set(source, 16);
    end
    IRQ_RX_CFG_APPLIED: begin
      // W has no effect in the SD build, so any legal W applies at the next frame
      reg_read(REG_RX_ACTIVE, cfg);
      cfg[3:0] = 4'(5 + round % 4);
      reg_write(REG_RX_CFG, cfg);
      reg_write(REG_RX_COMMIT, 32'h1);
      irq_wait_set(source, frame_limit);
      reg_expect(REG_RX_ACTIVE, cfg);
    end
    IRQ_RX_CFG_REJECTED: begin
      reg_read(REG_RX_ACTIVE, cfg);
      reg_write(REG_RX_CFG, {cfg[31:4], 4'd4});
      reg_write(REG_RX_COMMIT, 32'h1);
      reg_write(REG_RX_CFG, cfg);
      irq_wait_set(source, 16);
    end
    IRQ_SYNC: begin
      reg_write(REG_CTRL, ctrl_value | 32'h2);
      wait_cycles(64);
      reg_write(REG_IRQ_STATUS, IRQ_MASK);
      reg_write(REG_CTRL, ctrl_value & ~32'h2);
      irq_wait_set(source, frames_to_cycles(6.0) + 2000);
      prbs_settle(frames_to_cycles(16.0));
    end
    IRQ_LOF: begin
      line.set_channel(1'b1, -10.0);
      irq_wait_set(source, frames_to_cycles(8.0) + 1000);
      line.set_channel(noisy, ebn0_db);
      wait_rx_sync(frames_to_cycles(6.0) + 2000);
      prbs_settle(frames_to_cycles(16.0));
    end
    IRQ_LOM: begin
      // Deleting exactly one frame keeps the alignment and skips one index.
      line.slip(-int'(FRAME_SAMPLES));
      irq_wait_set(source, frames_to_cycles(4.0) + 256);
      prbs_settle(frames_to_cycles(16.0));
    end
    IRQ_HDR_ERROR: begin
      irq_flip_frame(frame);
      flip_header(frame);
      irq_wait_set(source, frames_to_cycles(4.0));
    end
    IRQ_UNCORRECTABLE: begin
      // The square is uncorrectable in the decoder model on random data, and the model checks
      // each outcome. A block that the decoder does clean up gets another square.
      for (int attempt = 0; attempt < 4; attempt++) begin
        irq_flip_frame(frame);
        flip_square(frame);
        run_frames(6.0);
        irq_read(status);
        if (status[source]) break;
      end
      irq_wait_set(source, 16);
    end
    IRQ_SD_OVERRUN: begin
      line.set_pace(1, 1);
      wait_cycles(int'(frames_to_cycles(3.0)));
      line.set_pace(pace_step, pace_period);
      irq_wait_set(source, frames_to_cycles(2.0));
      wait_cycles(int'(frames_to_cycles(4.0)));
      prbs_settle(frames_to_cycles(16.0));
    end
    IRQ_PRBS_ERROR: begin
      irq_flip_frame(frame);
      flip_codeword(frame);
      irq_wait_set(source, frames_to_cycles(8.0));
    end
    IRQ_PRBS_LOSS: begin
      prbs_settle(frames_to_cycles(16.0));
      prbs_garbage_burst(4);
      irq_wait_set(source, frames_to_cycles(10.0));
      prbs_settle(frames_to_cycles(16.0));
    end
    default: $fatal(1, "IRQ_STATUS.%s cannot be raised in the SD build", source.name());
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
  $display("sd_irq: %s set while masked, o_irq followed the enable and the clear", source.name());
endtask

// W1C OF HDR_ERROR AGAINST ITS SET
// A header error sets HDR_ERROR a fixed delay d after the edge h at which the word holding
// header bit 127 is taken, so o_irq first reads high at edge h + d and the bit is set by edge
// h + d - 1. A W1C completing at that edge meets the set and the bit stays set. One cycle later
// it clears the bit, one cycle earlier the set follows it. The o_irq trace shows each outcome.
task automatic irq_header_edge(longint frame, output longint taken);
  longint position;
  position = rx_frame_sample(frame) + longint'(HDR_W - 1);
  while (line.sample_edge(position) < 0) @(posedge i_clk);
  taken = line.sample_edge(position);
endtask

task automatic irq_meet();
  int            shift    [5] = '{0, 1, -1, 0, 0};
  bit            stays    [5] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b1};
  longint        frame;
  longint        taken;
  longint        start;
  longint        deadline;
  int            delay;
  int            met;
  logic   [31:0] status;

  irq_enable(32'h1 << IRQ_HDR_ERROR);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  irq_read(status);
  irq_rise_edge = -1;
  irq_flip_frame(frame);
  flip_header(frame);
  irq_header_edge(frame, taken);
  deadline = now() + frames_to_cycles(1.0);
  while (irq_rise_edge < 0) begin
    if (now() > deadline) $fatal(1, "o_irq not raised by HDR_ERROR within a frame");
    @(posedge i_clk);
  end
  delay = int'(irq_rise_edge - taken);
  $display("sd_irq: o_irq %0d cycles after the word with header bit 127", delay);
  result("hdr_error_irq_delay", $sformatf("%0d", delay));
  if (delay < 4) $fatal(1, "HDR_ERROR set %0d cycles after the header, too soon for a W1C", delay);

  met = 0;
  foreach (shift[i]) begin
    wait_cycles(int'(frames_to_cycles(1.0)));
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    irq_read(status);
    if (status[IRQ_HDR_ERROR]) $fatal(1, "HDR_ERROR set without a header error");
    irq_rise_edge = -1;
    irq_fall_edge = -1;
    irq_flip_frame(frame);
    flip_header(frame);
    irq_header_edge(frame, taken);
    start = taken + longint'(delay) - 3 + longint'(shift[i]);
    if (now() > start) $fatal(1, "the clear cannot start at edge %0d", start);
    while (now() < start) @(posedge i_clk);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_HDR_ERROR);
    if (now() != start + 2) $fatal(1, "W1C completed at edge %0d, expected %0d", now(), start + 2);
    wait_cycles(4);
    irq_read(status);
    if (irq_rise_edge != taken + longint'(delay))
      $fatal(
          1, "o_irq rose %0d cycles after the header, earlier %0d", irq_rise_edge - taken, delay
      );
    if (status[IRQ_HDR_ERROR] != stays[i])
      $fatal(
          1,
          "W1C completing %0d cycle(s) after the set of HDR_ERROR: bit %0d, expected %0d",
          shift[i],
          status[IRQ_HDR_ERROR],
          stays[i]
      );
    if (!stays[i] && irq_fall_edge != start + 3)
      $fatal(
          1, "o_irq fell at edge %0d after a W1C completing at edge %0d", irq_fall_edge, start + 2
      );
    if (shift[i] == 0) met++;
  end
  irq_enable(32'h0);
  result("hdr_error_w1c_meets", $sformatf("%0d", met));
endtask

// TEST: SD_IRQ
// The interrupt sources named by +irq_sources under PRBS31 traffic, then two sources enabled
// together, and with +irq_meet a W1C of HDR_ERROR in the cycle hardware sets it. TX_UNDERRUN and
// RX_MODE_CHANGE cannot be raised by a correct SD block, and every read checks that they stay
// clear.
localparam logic [31:0] SD_IRQ_SOURCES = 32'h0000_2DFF;

task automatic test_irq();
  logic [31:0] sources;
  logic [31:0] status;
  int          round;
  if (!$value$plusargs("irq_sources=%h", sources)) sources = SD_IRQ_SOURCES;
  prbs_start();
  sink.allow_loss = 1'b1;
  prbs_wait_lock(frames_to_cycles(12.0));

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
  if (o_irq) $fatal(1, "o_irq high with both enabled bits clear");

  if ($test$plusargs("irq_meet")) irq_meet();
  wait_rx_sync(frames_to_cycles(2.0));
  loopback_finish();
  result("irq_sources", $sformatf("0x%04h", sources));
endtask

// TEST: SD_CNT_SNAPSHOT
// Under traffic in both directions over a noisy line, both halves of every snapshot read the
// same twice while the live counters move, and no counter goes down from one snapshot to the
// next. Then single client words meet snapshots at every cycle around the increment of
// CNT_TX_WORDS: a snapshot shows the count before or after the word, stepping once, and a later
// snapshot always holds the word, so an increment that meets a snapshot is kept.
task automatic test_cnt_snapshot();
  localparam int ROUNDS = 12;
  localparam int FIRST_OFFSET = -2;
  localparam int LAST_OFFSET = 12;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [31:0] low_again;
  logic            [31:0] high_again;
  longint unsigned        value;
  longint unsigned        previous     [CNT_NUM];
  longint unsigned        words_before;
  longint unsigned        words_seen;
  longint unsigned        words_later;
  longint                 offer_edge;
  longint                 accept_edge;
  longint                 accepted;
  int                     step_offset;
  cnt_index_e             index;

  loopback_start();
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
      if (round != 0 && (index == CNT_TX_WORDS || index == CNT_TX_FRAMES) && value == previous[i])
        $fatal(1, "%s did not move between two snapshots under traffic", index.name());
      previous[i] = value;
    end
  end

  // single words against snapshots
  client.enable = 1'b0;
  while (client.pending) @(posedge i_clk);
  client.mode = SOURCE_SATURATE;
  step_offset = LAST_OFFSET + 1;
  for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
    wait_cycles(8);
    snapshot();
    read_counter(CNT_TX_WORDS, words_before);
    offer_edge = now() + 8;
    accepted   = client.accepted;
    fork
      // set between edges, so the source offers the word at the next edge whatever the order of
      // the processes
      begin
        while (now() < offer_edge) @(posedge i_clk);
        @(negedge i_clk);
        client.word_limit = client.offered + 1;
        client.enable     = 1'b1;
      end
      begin
        // the word is taken at offer_edge + 2 with tready high
        while (now() < offer_edge + longint'(offset)) @(posedge i_clk);
        snapshot();
      end
    join
    // the offer thread can end on a falling edge, and APB transfers start after a rising one
    @(posedge i_clk);
    read_counter(CNT_TX_WORDS, words_seen);
    while (client.accepted == accepted) begin
      if (now() > offer_edge + 64) $fatal(1, "single client word not taken");
      @(posedge i_clk);
    end
    accept_edge       = longint'(client.accept_cycle[$]);
    client.enable     = 1'b0;
    client.word_limit = 0;
    if (accept_edge != offer_edge + 2)
      $fatal(1, "client word taken at edge %0d, offered for edge %0d", accept_edge, offer_edge + 2);
    wait_cycles(16);
    snapshot();
    read_counter(CNT_TX_WORDS, words_later);
    if (words_later != words_before + 1)
      $fatal(
          1,
          "CNT_TX_WORDS %0d after one word, %0d before it, snapshot %0d cycle(s) from it",
          words_later,
          words_before,
          offset
      );
    if (words_seen != words_before && words_seen != words_before + 1)
      $fatal(1, "CNT_TX_WORDS snapshot %0d, %0d before one word", words_seen, words_before);
    if (words_seen == words_before + 1 && step_offset > offset) step_offset = offset;
    if (words_seen == words_before && step_offset <= offset)
      $fatal(
          1,
          "CNT_TX_WORDS snapshot went back at offset %0d after stepping at %0d",
          offset,
          step_offset
      );
  end
  if (step_offset > LAST_OFFSET || step_offset == FIRST_OFFSET)
    $fatal(
        1,
        "CNT_TX_WORDS snapshots did not step inside offsets %0d to %0d",
        FIRST_OFFSET,
        LAST_OFFSET
    );
  client.mode = SOURCE_RATE;
  $display(
      "sd_cnt_snapshot: %0d snapshots read twice, a snapshot completing %0d cycle(s) after the accepting edge first holds the word",
      ROUNDS, step_offset);
  result("snapshots", $sformatf("%0d", ROUNDS));
  result("tx_words_snapshot_step", $sformatf("%0d", step_offset));
  client.enable = 1'b1;
  run_frames(2.0);
  loopback_finish();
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
