// REGISTER ACCESS
task automatic reg_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
  logic error;
  apb.write(address, data, strobe, error);
  if (error) $fatal(1, "APB write of 0x%03h returned pslverr", address);
  if (address == REG_CTRL && strobe[0]) begin
    ctrl_value[7:0] = data[7:0] & CTRL_MASK[7:0];
    tx_held <= ctrl_value[0];
    rx_held <= ctrl_value[1];
  end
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

// RESULTS
function automatic void result(string key, string value);
  results.push_back({key, "=", value});
endfunction

task automatic write_results();
  int fd;
  fd = $fopen({dump_dir, "/test.txt"}, "w");
  if (fd == 0) $fatal(1, "cannot write %s/test.txt", dump_dir);
  $fwrite(fd, "test=%s\nseed=%0d\ncycles_total=%0d\n", test_name, seed, now());
  foreach (results[i]) $fwrite(fd, "%s\n", results[i]);
  $fclose(fd);
endtask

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
  repeat (cycles) @(posedge i_clk);
  client.clear_counts();
  line.underruns = 0;
  i_rst_n <= 1'b1;
  apb.read(REG_ID, data, error);
  if (error || data != ID_SD)
    $fatal(1, "first APB read after reset: ID 0x%08h pslverr %0d", data, error);
endtask

// RECEIVE
task automatic wait_rx_sync(longint limit);
  logic   [31:0] status;
  longint        deadline;
  deadline = now() + limit;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[STATUS_RX_STATE_LSB+:2] == ALIGN_SYNC && status[STATUS_RX_MODE_VALID] &&
        status[STATUS_RX_MODE_LSB+:6] == 6'(MODE_RESET_SD))
      break;
    if (now() > deadline)
      $fatal(1, "receiver not in SD sync after %0d cycles (STATUS 0x%08h)", limit, status);
    wait_cycles(8);
  end
endtask

// Runs the line for a number of frame periods and reads LATENCY about once a frame.
task automatic run_frames(real count);
  longint        stop;
  logic   [31:0] value;
  stop = now() + frames_to_cycles(count);
  while (now() < stop) begin
    reg_read(REG_LATENCY, value);
    rx_dump.latency_read(value);
    latency_reads++;
    wait_cycles(int'(frame_cycles()) - 2);
  end
endtask

// Loopback from the transmit side, with the client at 200 Gb/s once the receiver is in sync.
// The sink compares every word with the words sent only when the line is noiseless.
task automatic loopback_start();
  line.loopback = 1'b1;
  line.restart(offset);
  line.hold = 1'b0;
  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  sink.check    = noisy ? SINK_NONE : SINK_LOOPBACK;
  client.enable = 1'b1;
endtask

// Stops the client, lets the last payload leave, holds the line and records the counters.
task automatic loopback_finish();
  longint                 deadline;
  longint unsigned        value;
  logic            [31:0] data;
  client.enable = 1'b0;
  while (client.pending) @(posedge i_clk);
  if (sink.check != SINK_NONE) begin
    deadline = now() + frames_to_cycles(real'(SETTLE_FRAMES));
    while (sink.expected_word.size() != 0) begin
      if (now() > deadline)
        $fatal(1, "%0d of %0d client words arrived", sink.compared, client.accepted);
      @(posedge i_clk);
    end
  end
  run_frames(real'(SETTLE_FRAMES));
  line.hold = 1'b1;
  wait_cycles(DRAIN_CYCLES);

  snapshot();
  rx_dump.mark_snapshot();
  for (cnt_index_e index = index.first();; index = index.next()) begin
    read_counter(index, value);
    rx_dump.record(index.name(), value - (counter_base.exists(index) ? counter_base[index] : 0));
    if (index == index.last()) break;
  end
  reg_read(REG_RX_ACTIVE, data);
  rx_dump.record("RX_ACTIVE", 64'(data));

  // transmit counters since i_rst_n against what the line and the client saw
  read_counter(CNT_TX_WORDS, value);
  rx_dump.record("tx_counter_words", value);
  rx_dump.record("tx_seen_words", longint'(client.accepted));
  read_counter(CNT_TX_UNDERRUN, value);
  rx_dump.record("tx_counter_underruns", value);
  rx_dump.record("tx_seen_underruns", longint'(line.underruns));
  read_counter(CNT_TX_FRAMES, value);
  rx_dump.record("tx_counter_frames", value);
  rx_dump.record("tx_seen_frames", longint'(tx_heads));
  rx_dump.close();

  expect_counter(CNT_TX_WORDS, longint'(client.accepted));
  expect_counter(CNT_TX_UNDERRUN, longint'(line.underruns));
  expect_counter(CNT_RX_WORDS, longint'(sink.received));
  expect_counter(CNT_DECODE_DROP, 0);
  expect_counter(CNT_PRBS_ERR, prbs_ref_on ? longint'(prbs_ref_errors) : 0);
  result("client_words", $sformatf("%0d", client.accepted));
  result("rx_words", $sformatf("%0d", sink.received));
  result("rx_tuser_words", $sformatf("%0d", sink.user_words));
  result("latency_reads", $sformatf("%0d", latency_reads));
  $display("%s: %0d client words sent, %0d received (%0d with tuser), %0d line words", test_name,
           client.accepted, sink.received, sink.user_words, line.moved);
endtask
