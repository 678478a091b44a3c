// Unit testbench of the receive latency count with random line gaps.
module tb_msn_rx_latency;
  import msn_pkg::*;

  localparam int BLOCKS = 400;
  localparam longint ALIGN_DELAY = 5;  // line word to the aligner output
  localparam longint PARSE_DELAY = 4;  // first decoded beat to the parsed overhead
  localparam int HOLD = 6;  // blocks between arrival and output, as in a window
  localparam int FRAME_WORDS = 40;
  localparam int COUNT_MAX = 40;  // client words of a block, below the frame period

  // DUT
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  srst = 1'b0;
  logic                  valid;
  logic                  frame_start;
  logic [LINE_POS_W-1:0] frame_pos;
  logic [ LATENCY_W-1:0] block_stamp;
  logic                  out_first;
  logic [ LATENCY_W-1:0] out_stamp;
  logic                  block_out;
  logic [    SLOT_W-1:0] block_count;
  logic                  word_out;
  logic [ LATENCY_W-1:0] latency;

  // The SD build counts frame positions in samples, 640 to a line word, and sees the same words
  // with the position taken modulo 640.
  logic [LINE_POS_W-1:0] frame_pos_sd;
  logic [ LATENCY_W-1:0] block_stamp_sd;
  logic [ LATENCY_W-1:0] out_stamp_sd;
  logic [ LATENCY_W-1:0] latency_sd;

  always #1 clk = ~clk;

  msn_rx_latency u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_valid      (valid),
      .i_frame_start(frame_start),
      .i_frame_pos  (frame_pos),
      .o_block_stamp(block_stamp),
      .i_out_first  (out_first),
      .i_out_stamp  (out_stamp),
      .i_block_out  (block_out),
      .i_block_count(block_count),
      .i_word_out   (word_out),
      .o_latency    (latency)
  );

  msn_rx_latency #(
      .LINE_W(SD_LINE_SAMPLES)
  ) u_dut_sd (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_valid      (valid),
      .i_frame_start(frame_start),
      .i_frame_pos  (frame_pos_sd),
      .o_block_stamp(block_stamp_sd),
      .i_out_first  (out_first),
      .i_out_stamp  (out_stamp_sd),
      .i_block_out  (block_out),
      .i_block_count(block_count),
      .i_word_out   (word_out),
      .o_latency    (latency_sd)
  );

  // STIMULUS PLAN
  // Line words arrive with random gaps. Each block gets a frame start at a random bit offset, so
  // its first bit is in the frame start word or in the next one. The tb records the cycle of
  // that word and later sends the block through the decoder, overhead and client stages.
  longint cycle = 0;
  longint line_cycle[$];  // cycles in which a line word is taken
  longint first_bit_cycle[BLOCKS];
  longint first_bit_cycle_sd[BLOCKS];
  int count[BLOCKS];
  longint word_cycle[BLOCKS];  // cycle of the block's first client word, -1 if none
  int frame_start_at[longint];  // aligner cycle to block
  int frame_pos_at[longint];
  int capture_at[longint];  // cycle to read the block stamp, to block
  int out_first_at[longint];
  int block_out_at[longint];
  bit word_at[longint];
  int check_at[longint];  // cycle after a first word, to block
  logic [LATENCY_W-1:0] stamp_read[BLOCKS];
  logic [LATENCY_W-1:0] stamp_read_sd[BLOCKS];
  int checked = 0;
  int straddled = 0;
  int straddled_sd = 0;

  task automatic plan();
    longint t;
    longint next_client;
    int     word;
    t = 20;
    // line words, about one in three cycles idle
    while (line_cycle.size() < (BLOCKS + 1) * FRAME_WORDS) begin
      if ($urandom % 3 != 0) line_cycle.push_back(t);
      t++;
    end
    // frame starts at a fixed word spacing
    for (int b = 0; b < BLOCKS; b++) begin
      int     pos;
      longint start;
      pos = int'($urandom % HD_LINE_W);
      if ($urandom % 4 == 0) pos = HD_LINE_W - HDR_W + int'($urandom % HDR_W);
      start = line_cycle[b*FRAME_WORDS];
      first_bit_cycle[b] = (pos + HDR_W >= HD_LINE_W) ? line_cycle[b*FRAME_WORDS+1] : start;
      if (pos + HDR_W >= HD_LINE_W) straddled++;
      first_bit_cycle_sd[b] = ((pos % SD_LINE_SAMPLES) + HDR_W >= SD_LINE_SAMPLES) ?
          line_cycle[b*FRAME_WORDS+1] : start;
      if ((pos % SD_LINE_SAMPLES) + HDR_W >= SD_LINE_SAMPLES) straddled_sd++;
      frame_start_at[start+ALIGN_DELAY] = b;
      frame_pos_at[start+ALIGN_DELAY] = pos;
      capture_at[line_cycle[b*FRAME_WORDS+2]+ALIGN_DELAY] = b;
      count[b] = ($urandom % 5 == 0) ? 0 : 1 + int'($urandom % COUNT_MAX);
    end
    // decoder output, overhead and client words, blocks in order
    next_client = 0;
    for (int b = 0; b < BLOCKS - HOLD; b++) begin
      longint out_t;
      out_t = line_cycle[(b+HOLD)*FRAME_WORDS] + ALIGN_DELAY + 30;
      out_first_at[out_t] = b;
      block_out_at[out_t+PARSE_DELAY] = b;
      if (next_client < out_t + PARSE_DELAY + 3) next_client = out_t + PARSE_DELAY + 3;
      word_cycle[b] = -1;
      word = 0;
      while (word < count[b]) begin
        if ($urandom % 4 != 0) begin
          word_at[next_client] = 1'b1;
          if (word == 0) begin
            word_cycle[b] = next_client;
            check_at[next_client+1] = b;
          end
          word++;
        end
        next_client++;
      end
    end
  endtask

  // DRIVER AND CHECKER
  int line_index = 0;

  task automatic drive(longint t);
    valid = line_index < line_cycle.size() && line_cycle[line_index] + ALIGN_DELAY == t;
    if (valid) line_index++;
    frame_start = frame_start_at.exists(t);
    frame_pos = frame_start ? LINE_POS_W'(frame_pos_at[t]) : LINE_POS_W'($urandom);
    frame_pos_sd = LINE_POS_W'(int'(frame_pos) % SD_LINE_SAMPLES);
    out_first = out_first_at.exists(t);
    out_stamp = out_first ? stamp_read[out_first_at[t]] : LATENCY_W'($urandom);
    out_stamp_sd = out_first ? stamp_read_sd[out_first_at[t]] : LATENCY_W'($urandom);
    block_out = block_out_at.exists(t);
    block_count = block_out_at.exists(t - 1) ? SLOT_W'(count[block_out_at[t-1]]) :
        SLOT_W'($urandom);
    word_out = word_at.exists(t);
  endtask

  task automatic check(longint t);
    if (capture_at.exists(t)) begin
      int b;
      b = int'(capture_at[t]);
      stamp_read[b] = block_stamp;
      stamp_read_sd[b] = block_stamp_sd;
      if (block_stamp_sd != LATENCY_W'(first_bit_cycle_sd[b] + stamp_offset))
        $fatal(
            1,
            "%0d: SD block %0d stamp %0d, its first sample came in cycle %0d",
            t,
            b,
            block_stamp_sd,
            first_bit_cycle_sd[b]
        );
      if (block_stamp != LATENCY_W'(first_bit_cycle[b] + stamp_offset))
        $fatal(
            1,
            "%0d: block %0d stamp %0d, its first bit came in cycle %0d",
            t,
            b,
            block_stamp,
            first_bit_cycle[b]
        );
    end
    if (check_at.exists(t)) begin
      int b;
      b = int'(check_at[t]);
      if (latency != LATENCY_W'(word_cycle[b] - first_bit_cycle[b]))
        $fatal(
            1,
            "%0d: block %0d latency %0d, expected %0d",
            t,
            b,
            latency,
            word_cycle[b] - first_bit_cycle[b]
        );
      if (latency_sd != LATENCY_W'(word_cycle[b] - first_bit_cycle_sd[b]))
        $fatal(
            1,
            "%0d: SD block %0d latency %0d, expected %0d",
            t,
            b,
            latency_sd,
            word_cycle[b] - first_bit_cycle_sd[b]
        );
      checked++;
    end
  endtask

  // The stamp counter and the tb count cycles from different origins.
  longint stamp_offset;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) cycle++;
      if (cycle == 1) stamp_offset = longint'(u_dut.now_r) - cycle;
      drive(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n) check(cycle);
  end

  // RUN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    plan();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (cycle > line_cycle[line_cycle.size()-1] + 4000);
    $display("blocks %0d, straddled %0d (SD %0d), first words checked %0d", BLOCKS, straddled,
             straddled_sd, checked);
    if (checked < BLOCKS / 2 || straddled == 0 || straddled_sd == 0) begin
      $fatal(1, "too few cases reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
