// DSP model of the SD line: transmit pace, soft AWGN channel and receive words.
module msn_tb_sd_line
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_tx_held,   // transmit path in soft reset
    input  logic [SD_LINE_SAMPLES-1:0] i_tx_data,
    input  logic                       i_tx_valid,
    output logic                       o_tx_ready,
    output logic [   SD_RX_LINE_W-1:0] o_rx_data,
    output logic                       o_rx_valid
);

  localparam longint FRAME_SAMPLES = longint'(HDR_W) + longint'(SD_N * SD_N);
  localparam longint WORD_SAMPLES = longint'(SD_LINE_SAMPLES);
  localparam int RING_SIZE = 1 << 14;  // samples waiting for a receive word
  localparam int LEVELS = 4;
  localparam real STEP = 0.25;  // reliability thresholds at 0.25, 0.5 and 0.75
  localparam real TWO_PI = 6.283185307179586;

  // SETTINGS
  bit hold = 1'b1;  // ready low in every cycle
  int pace_step = 285;  // line words per pace_period cycles
  int pace_period = 352;
  bit loopback = 1'b0;
  bit noisy = 1'b0;
  real ebn0_db = 99.0;
  bit invert = 1'b0;  // 180-degree rotation

  // PACE AND TRANSMIT STATE
  int credit = 0;
  bit armed = 1'b0;  // a word has moved since the transmit path left reset
  longint tx_bits = 0;  // bits moved since the transmit path left reset
  longint moved = 0;
  longint underruns = 0;  // since the last i_rst_n
  longint cycle = 0;

  // CHANNEL STATE
  logic [2:0] ring[RING_SIZE];
  int ring_head = 0;
  int ring_count = 0;
  int delete_left = 0;
  real sigma = 0.0;
  bit spare_valid = 1'b0;
  real spare = 0.0;
  int slip_request = 0;
  bit slip_pending = 1'b0;
  int restart_offset = -1;
  bit restart_done = 1'b0;

  // RECEIVE STREAM
  // Sample positions count from the last channel restart.
  longint restart_frame_sample = 0;  // a transmit frame start in the receive stream
  longint rx_samples = 0;  // samples delivered since the restart
  longint slip_sample = -1;  // receive stream position of the last slip
  longint word_edge[$];  // edge at which each receive word is taken
  longint rx_words = 0;
  bit flip_sample[longint];  // stream positions whose sign is inverted on the way in
  longint flips_done = 0;

  // CONTROL
  task automatic set_pace(int step, int period);
    pace_step   = step;
    pace_period = period;
    credit      = 0;
  endtask

  task automatic set_channel(bit with_noise, real db);
    real esn0;
    noisy   = with_noise;
    ebn0_db = db;
    esn0    = 10.0 ** ((db + 20.0 * $log10(real'(SD_K) / real'(SD_N))) / 10.0);
    sigma   = $sqrt(0.5 / esn0);
  endtask

  // Flush the channel and place the next transmit frame start at a sample offset of a receive
  // word.
  task automatic restart(int offset);
    restart_done   = 1'b0;
    restart_offset = offset;
  endtask

  // insert random samples (positive) or delete samples (negative) at the next moved word
  task automatic slip(int samples);
    slip_request = samples;
    slip_pending = 1'b1;
  endtask

  function automatic longint word_taken_edge(longint index);
    int position;
    if (index < 0 || index >= longint'(word_edge.size())) return -1;
    position = int'(index);
    return word_edge[position];
  endfunction

  // edge at which the receive word holding a stream sample was taken, -1 before it arrives
  function automatic longint sample_edge(longint sample);
    return (sample < 0) ? -1 : word_taken_edge(sample / WORD_SAMPLES);
  endfunction

  // SAMPLES
  // Box-Muller gives two independent samples per pair of uniform numbers.
  function automatic real gaussian();
    real u1;
    real u2;
    real radius;
    if (spare_valid) begin
      spare_valid = 1'b0;
      return spare;
    end
    u1          = (real'($urandom) + 1.0) / 4294967296.0;
    u2          = real'($urandom) / 4294967296.0;
    radius      = $sqrt(-2.0 * $ln(u1));
    spare       = radius * $sin(TWO_PI * u2);
    spare_valid = 1'b1;
    return radius * $cos(TWO_PI * u2);
  endfunction

  function automatic logic [2:0] channel_sample(logic bit_value);
    real value;
    int  level;
    value = bit_value ? -1.0 : 1.0;
    if (noisy) value += sigma * gaussian();
    level = int'($floor((value < 0.0 ? -value : value) / STEP));
    if (level > LEVELS - 1) level = LEVELS - 1;
    return {(value < 0.0) ^ invert, 2'(level)};
  endfunction

  task automatic push(logic [2:0] sample);
    longint position;
    if (ring_count == RING_SIZE) $fatal(1, "SD line: channel buffer overflow");
    position = rx_samples + longint'(ring_count);
    if (flip_sample.exists(position)) begin
      sample[2] = ~sample[2];
      flip_sample.delete(position);
      flips_done++;
    end
    ring[(ring_head+ring_count)%RING_SIZE] = sample;
    ring_count++;
  endtask

  // position in the receive stream of the next sample to enter the channel
  function automatic longint next_position();
    return rx_samples + longint'(ring_count);
  endfunction

  task automatic push_random(int samples);
    for (int i = 0; i < samples; i++) push(3'($urandom));
  endtask

  task automatic push_word(logic [SD_LINE_SAMPLES-1:0] word);
    for (int k = 0; k < SD_LINE_SAMPLES; k++) begin
      if (delete_left > 0) delete_left--;
      else push(channel_sample(word[k]));
    end
  endtask

  task automatic pop_word(output logic [SD_RX_LINE_W-1:0] word);
    for (int k = 0; k < SD_LINE_SAMPLES; k++) begin
      word[3*k+:3] = ring[ring_head];
      ring_head    = (ring_head + 1) % RING_SIZE;
    end
    ring_count -= SD_LINE_SAMPLES;
  endtask

  // MODEL
  // A moved transmit word enters the channel in the cycle it moves, and a receive word leaves as
  // soon as the channel holds one, so the receive line keeps the pace of the transmit line.
  always @(posedge i_clk) begin
    logic   [SD_RX_LINE_W-1:0] word;
    bit                        word_valid;
    longint                    to_frame;
    int                        prepend;
    cycle++;
    word_valid = 1'b0;
    word       = '0;

    if (loopback && restart_offset >= 0) begin
      to_frame = (FRAME_SAMPLES - tx_bits % FRAME_SAMPLES) % FRAME_SAMPLES;
      prepend  = int'((longint'(restart_offset) - to_frame) % WORD_SAMPLES);
      if (prepend < 0) prepend += SD_LINE_SAMPLES;
      ring_head   = 0;
      ring_count  = 0;
      delete_left = 0;
      rx_samples  = 0;
      word_edge.delete();
      flip_sample.delete();
      push_random(prepend);
      restart_frame_sample = longint'(prepend) + to_frame;
      slip_sample = -1;
      restart_offset = -1;
      restart_done = 1'b1;
    end

    if (i_tx_valid && o_tx_ready && i_rst_n) begin
      moved++;
      armed = 1'b1;
      if (loopback) begin
        if (slip_pending) begin
          slip_sample = rx_samples + longint'(ring_count);
          if (slip_request > 0) push_random(slip_request);
          else delete_left = -slip_request;
          slip_pending = 1'b0;
        end
        push_word(i_tx_data);
      end
      tx_bits += WORD_SAMPLES;
    end else if (o_tx_ready && !i_tx_valid && armed && i_rst_n && !i_tx_held) begin
      underruns++;
    end
    if (!i_rst_n || i_tx_held) begin
      armed   = 1'b0;
      tx_bits = 0;
    end

    if (ring_count >= SD_LINE_SAMPLES) begin
      pop_word(word);
      word_valid = 1'b1;
      rx_samples += WORD_SAMPLES;
      rx_words++;
      word_edge.push_back(cycle + 1);
    end
    o_rx_valid <= word_valid;
    o_rx_data  <= word;

    if (hold) begin
      o_tx_ready <= 1'b0;
    end else begin
      credit += pace_step;
      if (credit >= pace_period) begin
        credit -= pace_period;
        o_tx_ready <= 1'b1;
      end else begin
        o_tx_ready <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  // The line contract still holds in the cycle after the soft reset write, so the check pauses
  // one cycle later than the reset.
  logic                       stalled = 1'b0;
  logic [SD_LINE_SAMPLES-1:0] stalled_word;
  logic                       held_seen = 1'b0;

  always @(posedge i_clk) begin
    stalled      <= i_tx_valid && !o_tx_ready;
    stalled_word <= i_tx_data;
    held_seen    <= i_tx_held;
  end

  a_line_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (i_tx_held && held_seen))
    stalled |-> i_tx_valid && i_tx_data == stalled_word)
  else $fatal(1, "SD transmit line word changed or dropped while not taken");

endmodule
