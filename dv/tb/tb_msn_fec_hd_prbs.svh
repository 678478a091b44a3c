// PRBS31 reference checker, error injection after the decoder and the end-to-end PRBS test.

// PRBS31 REFERENCE
// Checks every client word once enabled, with the lock and reload rules of the checker.
localparam int PRBS_LOSS_RUN = 64;  // consecutive errored words that force a reload

bit prbs_ref_on = 1'b0;
bit prbs_ref_loaded = 1'b0;
bit prbs_ref_lock = 1'b0;
logic [PRBS_LEN-1:0] prbs_ref_state;  // bit 0 is the oldest of the last 31 sequence bits
int prbs_ref_run = 0;
longint prbs_ref_errors = 0;
longint prbs_ref_losses = 0;
longint prbs_ref_checked = 0;
longint prbs_ref_error_edge[$];  // edge of every word with mismatches

// The prediction is written out here, because Verilator 5.052 got it wrong through a function
// with an inout state argument.
always @(posedge i_clk) begin
  logic [CLIENT_W-1:0] predicted;
  logic [PRBS_LEN-1:0] state;
  logic                next_bit;
  int                  mismatches;
  if (!i_rst_n) begin
    prbs_ref_loaded = 1'b0;
    prbs_ref_lock   = 1'b0;
    prbs_ref_run    = 0;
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
      mismatches = $countones(predicted ^ o_rx_tdata);
      prbs_ref_checked++;
      prbs_ref_errors += longint'(mismatches);
      if (mismatches == 0) begin
        prbs_ref_lock = 1'b1;
        prbs_ref_run  = 0;
      end else begin
        prbs_ref_error_edge.push_back(now());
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

// ERRORS AFTER THE DECODER
// One payload bit of a decoded beat is inverted on its way into the egress. The force is released
// at the next rising edge, after the egress has taken the beat, because Verilator keeps a released
// value until the decoder drives a new one, and a release one cycle later left the stale beat in
// place of the next. The beat is never forced in two cycles in a row.
bit                  flip_request = 1'b0;
bit                  flip_forced = 1'b0;
logic   [BEAT_W-1:0] flip_data;
longint              flips_placed = 0;

// Beat bit of a payload bit in a data slot at C = C_max, -1 when the tries miss. Row k of the
// beat is taken at bits k*m to k*m + m - 1, the layout of the transmit beat.
function automatic int payload_bit(rx_beat_t beat);
  mode_t  mode;
  int     m;
  int     info;
  int     rows;
  int     slots;
  int     count;
  int     row;
  int     row_in_beat;
  int     column;
  int     slot;
  longint n;
  mode = beat.mode;
  if (mode.code != CODE_HD || !mode_valid(mode)) return -1;
  m     = int'(mode_m(mode.m_sel));
  info  = int'(mode_info_per_row(mode));
  rows  = int'(mode_rows_per_beat(mode.m_sel));
  slots = int'(mode_slots(mode));
  count = count_limit(mode);
  for (int tries = 0; tries < 16; tries++) begin
    row_in_beat = $urandom_range(rows - 1);
    column      = $urandom_range(info - 1);
    row         = int'(beat.row) + row_in_beat;
    if (row >= m) continue;
    n = longint'(row) * longint'(info) + longint'(column);
    if (n < longint'(OH_W) || n >= longint'(OH_W) + longint'(CLIENT_W) * longint'(slots)) continue;
    slot = int'((n - longint'(OH_W)) / longint'(CLIENT_W));
    if ((slot + 1) * count / slots == slot * count / slots) continue;
    return row_in_beat * m + column;
  end
  return -1;
endfunction

always @(posedge i_clk) begin
  if (flip_forced) begin
    release dut.decoded_data;
    flip_forced = 1'b0;
  end
end

always @(negedge i_clk) begin
  int index;
  if (flip_request && i_rst_n && dut.decoded_valid) begin
    index = payload_bit(rx_beat_t'(dut.decoded_beat));
    if (index >= 0) begin
      flip_data        = dut.decoded_data;
      flip_data[index] = ~flip_data[index];
      force dut.decoded_data = flip_data;
      flip_forced  = 1'b1;
      flip_request = 1'b0;
      flips_placed++;
    end
  end
end

// Places one flip and returns the edge of the client word that carries it.
task automatic prbs_flip(output longint word_edge);
  int     errored;
  longint deadline;
  errored      = prbs_ref_error_edge.size();
  deadline     = now() + frames_to_cycles(real'(WINDOW_MAX + 4), test_mode);
  flip_request = 1'b1;
  while (prbs_ref_error_edge.size() == errored) begin
    if (now() > deadline) $fatal(1, "flip %0d: no errored client word in time", flips_placed);
    @(posedge i_clk);
  end
  word_edge = prbs_ref_error_edge[$];
endtask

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

task automatic prbs_expect_count(string what);
  longint unsigned count;
  wait_cycles(32);
  snapshot();
  read_counter(CNT_PRBS_ERR, count);
  if (count != longint'(prbs_ref_errors))
    $fatal(1, "%s: CNT_PRBS_ERR %0d, reference checker %0d", what, count, prbs_ref_errors);
endtask

// W1C OF PRBS_ERROR AGAINST ITS SET
// o_irq is sampled before the edge like the client words, so both edges count alike.
longint irq_rise_edge = -1;
logic   irq_level = 1'b0;

always @(posedge i_clk) begin
  if (o_irq && !irq_level) irq_rise_edge = now();
  irq_level = o_irq;
end

// An isolated flip gives the delay d from the errored word (edge c) to the first edge with o_irq
// high, so the bit is set by edge c + d - 1. A write started right after edge e completes at edge
// e + 2, so e = c + d - 3 makes the clear meet the set. One cycle later it clears the bit, one
// cycle earlier the set follows it.
task automatic prbs_irq_meet();
  longint        word_edge;
  longint        deadline;
  int            delay;
  int            offset    [3] = '{-3, -2, -4};
  bit            stays     [3] = '{1'b1, 1'b0, 1'b1};
  logic   [31:0] status;

  irq_enable(32'h1 << IRQ_PRBS_ERROR);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  irq_read(status);
  irq_rise_edge = -1;
  prbs_flip(word_edge);
  deadline = now() + 64;
  while (irq_rise_edge < 0) begin
    if (now() > deadline) $fatal(1, "o_irq not raised by PRBS_ERROR within 64 cycles");
    @(posedge i_clk);
  end
  delay = int'(irq_rise_edge - word_edge);
  $display("prbs_e2e %s: o_irq %0d cycles after the errored word", mode_name(test_mode), delay);
  result("prbs_irq_delay", $sformatf("%0d", delay));

  foreach (offset[i]) begin
    wait_cycles(64);
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    irq_read(status);
    if (status[IRQ_PRBS_ERROR]) $fatal(1, "PRBS_ERROR set without an errored word");
    prbs_flip(word_edge);
    if (now() > word_edge + longint'(delay + offset[i]))
      $fatal(1, "the clear cannot start %0d cycles after the errored word", delay + offset[i]);
    while (now() < word_edge + longint'(delay + offset[i])) @(posedge i_clk);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_PRBS_ERROR);
    wait_cycles(4);
    irq_read(status);
    if (status[IRQ_PRBS_ERROR] != stays[i])
      $fatal(
          1,
          "W1C completing %0d cycles after the set of PRBS_ERROR: bit %0d, expected %0d",
          offset[i] + 2,
          status[IRQ_PRBS_ERROR],
          stays[i]
      );
  end
  irq_enable(32'h0);
endtask

// TEST: PRBS_E2E
// PRBS31 generated by the transmitter, looped through the line and checked by the receiver, first
// clean, then with flips after the decoder, then through a line burst long enough for 64
// consecutive errored words. CNT_PRBS_ERR must equal the reference checker's count after each
// phase, and the flips the number placed.
task automatic test_prbs_e2e();
  localparam int FLIPS = 24;
  localparam real BURST_RATE = 0.03;
  logic   [31:0] cfg;
  logic   [31:0] passes;
  logic   [31:0] status;
  longint        word_edge;
  longint        deadline;
  int            burst_frames;
  string         name;

  name = mode_name(test_mode);
  legal_rx_set(cfg, passes);
  cfg[RX_CFG_PRBS_CHK] = 1'b1;
  rx_commit_accepted(cfg, passes);
  prbs_ref_on = 1'b1;
  tx_configure(test_mode, 1'b1, 32'h0);
  rx_start_loopback(0, 0, 0.0);
  line.mode = READY_ALWAYS;
  wait_rx_sync(test_mode, frames_to_cycles(6.0, test_mode) + 2000);

  // clean
  prbs_wait_lock(frames_to_cycles(real'(2 * WINDOW_MAX + 4), test_mode) + 1024);
  wait_segment_frames(monitor.segment_frames + 4);
  prbs_expect_count("clean line");
  if (prbs_ref_errors != 0) $fatal(1, "%0d PRBS errors on a clean line", prbs_ref_errors);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_PRBS_ERROR | 32'h1 << IRQ_PRBS_LOSS);

  // flips after the decoder
  for (int i = 0; i < FLIPS; i++) begin
    prbs_flip(word_edge);
    wait_cycles($urandom_range(40, 4));
  end
  prbs_expect_count("flips");
  if (prbs_ref_errors != flips_placed)
    $fatal(1, "%0d flips placed, the reference counts %0d errors", flips_placed, prbs_ref_errors);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PRBS_ERROR,
             32'h1 << IRQ_PRBS_ERROR | 32'h1 << IRQ_PRBS_LOSS);
  reg_expect(REG_STATUS, 32'h1 << STATUS_PRBS_LOCK, 32'h1 << STATUS_PRBS_LOCK);
  $display("prbs_e2e %s: %0d flips after the decoder counted exactly", name, flips_placed);

  prbs_irq_meet();
  prbs_expect_count("flips for the clear");

  // Loss of lock. The burst lasts until the reference has lost lock and seen another 64 words.
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  burst_frames = 2 + (2 * PRBS_LOSS_RUN + count_limit(test_mode) - 1) / count_limit(test_mode);
  receiver.error_rate = BURST_RATE;
  deadline = now() + frames_to_cycles(real'(burst_frames + WINDOW_MAX + 4), test_mode);
  while (prbs_ref_losses == 0) begin
    if (now() > deadline) $fatal(1, "reference lock kept through a burst at %0.2f", BURST_RATE);
    @(posedge i_clk);
  end
  wait_cycles(8);
  reg_read(REG_STATUS, status);
  if (status[STATUS_PRBS_LOCK] && !prbs_ref_lock)
    $fatal(1, "STATUS.PRBS_LOCK set after 64 errored words");
  wait_cycles(int'(real'(burst_frames) * frame_cycles(test_mode)));
  receiver.error_rate = 0.0;
  wait_rx_sync(test_mode, frames_to_cycles(8.0, test_mode) + 4000);
  prbs_wait_lock(frames_to_cycles(real'(2 * WINDOW_MAX + 8), test_mode) + 1024);
  wait_segment_frames(monitor.segment_frames + 2);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PRBS_LOSS, 32'h1 << IRQ_PRBS_LOSS);
  prbs_expect_count("burst");
  $display("prbs_e2e %s: %0d words checked, %0d errors, %0d losses of lock", name,
           prbs_ref_checked, prbs_ref_errors, prbs_ref_losses);
  result("prbs_words", $sformatf("%0d", prbs_ref_checked));
  result("prbs_errors", $sformatf("%0d", prbs_ref_errors));
  result("prbs_losses", $sformatf("%0d", prbs_ref_losses));
  finish_tx();
endtask
