// Unit testbench of the SD encoder against vectors from the model.
module tb_msn_sd_encoder;
  import msn_pkg::*;
  import msn_sd_pkg::*;

  localparam int MAX_CYCLES = 200_000;
  localparam int DRAIN_TIMEOUT = 20_000;
  localparam int GF_ORDER = (1 << SD_GF_M) - 1;
  localparam int VECTOR_BLOCKS = 12;

  typedef struct {
    logic [BEAT_W-1:0] data;
    tx_beat_t          beat;
    logic [BEAT_W-1:0] coded;  // expected output
  } beat_item_t;

  logic                  clk;
  logic                  rst_n;
  logic                  srst;
  logic                  in_valid;
  logic                  in_ready;
  logic     [BEAT_W-1:0] in_data;
  tx_beat_t              in_beat;
  logic                  out_valid;
  logic                  out_ready;
  logic     [BEAT_W-1:0] out_data;
  tx_beat_t              out_beat;

  msn_sd_encoder dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_beat_valid (in_valid),
      .o_beat_ready (in_ready),
      .i_beat_data  (in_data),
      .i_beat       (in_beat),
      .o_coded_valid(out_valid),
      .i_coded_ready(out_ready),
      .o_coded_data (out_data),
      .o_coded_beat (out_beat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TEST KNOBS
  int                      cycle;
  int                      seed;
  int                      valid_pct;
  int                      ready_pct;
  int                      beats_checked;
  int                      blocks_checked;
  int                      lines_checked;
  int                      last_out_cycle;
  int                      full_rate_gaps;
  int                      input_stalls;
  logic                    full_rate;
  logic                    in_reset;
  logic                    drop_offer;
  beat_item_t              send_q         [$];
  beat_item_t              expect_q       [$];

  // MODEL VECTORS
  logic       [BEAT_W-1:0] vector_in      [$];
  logic       [BEAT_W-1:0] vector_out     [$];

  task automatic read_beats(string path, ref logic [BEAT_W-1:0] beats[$]);
    int fd;
    string line;
    logic [BEAT_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() < BEAT_W / 4) continue;
      if ($sscanf(line, "%h", value) != 1) $fatal(1, "bad beat in %s", path);
      beats.push_back(value);
    end
    $fclose(fd);
  endtask

  // GF(2^8) REFERENCE
  logic [SD_GF_M-1:0] alpha_pow[GF_ORDER];

  initial begin
    logic [SD_GF_M:0] value;
    value = (SD_GF_M + 1)'(1);
    for (int i = 0; i < GF_ORDER; i++) begin
      alpha_pow[i] = value[SD_GF_M-1:0];
      value = value << 1;
      if (value[SD_GF_M]) value = value ^ SD_GF_POLY;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DRIVER
  // The driver keeps presenting beats while the encoder is in reset, so the first beat after a
  // reset is offered in the first cycle after its release.
  beat_item_t current;

  always @(posedge clk) begin
    if (in_valid && in_ready) expect_q.push_back(current);
    if (in_valid && !in_ready && !in_reset) input_stalls++;
    if (drop_offer) begin
      drop_offer = 1'b0;
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (send_q.size() > 0 && (in_reset || $urandom_range(99) < valid_pct)) begin
        current = send_q.pop_front();
        in_valid <= 1'b1;
        in_data  <= current.data;
        in_beat  <= current.beat;
      end else begin
        in_valid <= 1'b0;
        in_data  <= {BEAT_W / 32{$urandom()}};
        in_beat  <= tx_beat_t'($bits(tx_beat_t)'($urandom()));
      end
    end
  end

  // OUTPUT CHECK
  logic [SD_N-1:0] rows[SD_N];

  function automatic void check_line(string kind, int index, logic [SD_N-1:0] line);
    logic [SD_GF_M-1:0] s1;
    logic [SD_GF_M-1:0] s3;
    int exponent;
    s1 = '0;
    s3 = '0;
    for (int s = 0; s < SD_N - 1; s++) begin
      if (line[s]) begin
        exponent = SD_N - 2 - s;
        s1 = s1 ^ alpha_pow[exponent];
        s3 = s3 ^ alpha_pow[(3*exponent)%GF_ORDER];
      end
    end
    if (s1 != '0 || s3 != '0) $fatal(1, "%s %0d: S1 %h S3 %h", kind, index, s1, s3);
    if (^line) $fatal(1, "%s %0d: odd parity", kind, index);
    lines_checked++;
  endfunction

  function automatic void check_block();
    logic [SD_N-1:0] column;
    for (int r = 0; r < SD_N; r++) check_line("row", r, rows[r]);
    for (int c = 0; c < SD_N; c++) begin
      for (int r = 0; r < SD_N; r++) column[r] = rows[r][c];
      check_line("column", c, column);
    end
    blocks_checked++;
  endfunction

  function automatic void check_beat(logic [BEAT_W-1:0] data, tx_beat_t beat);
    beat_item_t want;
    if (expect_q.size() == 0) $fatal(1, "output beat with nothing sent");
    want = expect_q.pop_front();
    if (beat != want.beat) $fatal(1, "sideband %h, expected %h", beat, want.beat);
    if (beat.header) begin
      if (data != want.data) $fatal(1, "header beat changed");
    end else begin
      for (int k = 0; k < SD_ROWS; k++) begin
        for (int c = 0; c < SD_N; c++) begin
          if (data[k*SD_N+c] != want.coded[k*SD_N+c]) begin
            $fatal(1, "row %0d column %0d is %b, the model has %b", int'(beat.row) + k, c,
                   data[k*SD_N+c], want.coded[k*SD_N+c]);
          end
        end
        rows[int'(beat.row)+k] = data[k*SD_N+:SD_N];
      end
      if (beat.last) check_block();
    end
    beats_checked++;
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      out_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        check_beat(out_data, out_beat);
        if (full_rate && last_out_cycle >= 0 && cycle != last_out_cycle + 1) full_rate_gaps++;
        last_out_cycle <= cycle;
      end
      out_ready <= $urandom_range(99) < ready_pct;
    end
  end

  assign in_reset = !rst_n || srst;

  // STIMULUS
  task automatic queue_frame(int block, logic chain_start);
    beat_item_t item;
    item.data = '0;
    for (int b = 0; b < HDR_W; b++) item.data[b] = 1'($urandom());
    item.coded = item.data;
    item.beat = '{
        header: 1'b1,
        last: 1'b0,
        chain_start: chain_start,
        mode: MODE_RESET_SD,
        row: '0
    };
    send_q.push_back(item);

    for (int b = 0; b < SD_BEATS; b++) begin
      item.data = vector_in[block*SD_BEATS+b];
      item.coded = vector_out[block*SD_BEATS+b];
      item.beat = '{
          header: 1'b0,
          last: b == SD_BEATS - 1,
          chain_start: chain_start,
          mode: MODE_RESET_SD,
          row: ROW_W'(b * SD_ROWS)
      };
      send_q.push_back(item);
    end
  endtask

  task automatic queue_blocks(int first, int count);
    for (int n = 0; n < count; n++) queue_frame(first + n, n == 0);
  endtask

  task automatic wait_drained();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || expect_q.size() != 0 || in_valid) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_TIMEOUT) $fatal(1, "beats stuck in the encoder");
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic expect_blocks(int start_count, int blocks);
    if (blocks_checked - start_count != blocks) begin
      $fatal(1, "checked %0d blocks, expected %0d", blocks_checked - start_count, blocks);
    end
  endtask

  // Waits until the given row of the current block has been taken, then holds the chosen reset for
  // four cycles while the first beat of the next blocks is offered.
  task automatic reset_mid_block(logic use_srst, int row, int next_block, int count);
    while (!(in_valid && in_ready && !in_beat.header && int'(in_beat.row) == row)) @(posedge clk);
    repeat (2) @(posedge clk);
    if (use_srst) srst <= 1'b1;
    else rst_n <= 1'b0;
    @(posedge clk);
    send_q.delete();
    drop_offer = 1'b1;
    queue_blocks(next_block, count);
    repeat (3) @(posedge clk);
    expect_q.delete();
    if (!(in_valid && in_beat.header)) $fatal(1, "the next frame is not offered in reset");
    if (use_srst) srst <= 1'b0;
    else rst_n <= 1'b1;
    @(posedge clk);
    if (!(in_valid && in_ready)) $fatal(1, "no beat taken in the first cycle after reset");
  endtask

  initial begin
    int start_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    begin
      string dir;
      if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=<folder> is required");
      read_beats({dir, "/sd_enc_in.hex"}, vector_in);
      read_beats({dir, "/sd_enc_out.hex"}, vector_out);
    end
    if (vector_in.size() != VECTOR_BLOCKS * SD_BEATS || vector_out.size() != vector_in.size()) begin
      $fatal(1, "%0d and %0d vector beats, expected %0d", vector_in.size(), vector_out.size(),
             VECTOR_BLOCKS * SD_BEATS);
    end

    cycle          = 0;
    beats_checked  = 0;
    blocks_checked = 0;
    lines_checked  = 0;
    full_rate      = 1'b0;
    full_rate_gaps = 0;
    input_stalls   = 0;
    last_out_cycle = -1;
    valid_pct      = 100;
    ready_pct      = 100;
    in_valid       = 1'b0;
    drop_offer     = 1'b0;
    rst_n          = 1'b0;
    srst           = 1'b0;

    // The first frame is offered during reset and must be taken in the first cycle after it.
    queue_blocks(0, 4);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(in_valid && in_ready)) $fatal(1, "no beat taken in the first cycle after reset");

    // Random gaps on the input and stalls on the output.
    valid_pct   = 70;
    ready_pct   = 60;
    start_count = 0;
    wait_drained();
    expect_blocks(start_count, 4);

    // Soft reset in the middle of block 4, then blocks 5 and 6.
    start_count = blocks_checked;
    valid_pct   = 80;
    ready_pct   = 50;
    queue_blocks(4, 1);
    reset_mid_block(1'b1, 120, 5, 2);
    wait_drained();
    expect_blocks(start_count, 2);

    // Block reset while the split beat of block 7 is inside, then blocks 8 and 9.
    start_count = blocks_checked;
    queue_blocks(7, 1);
    reset_mid_block(1'b0, SD_SPLIT_ROW, 8, 2);
    wait_drained();
    expect_blocks(start_count, 2);

    // Full rate, one beat per cycle with no stall on either side.
    valid_pct = 100;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    start_count    = blocks_checked;
    input_stalls   = 0;
    full_rate      = 1'b1;
    last_out_cycle = -1;
    queue_blocks(10, 2);
    wait_drained();
    full_rate = 1'b0;
    expect_blocks(start_count, 2);
    if (full_rate_gaps != 0) $fatal(1, "%0d gaps in the output at full rate", full_rate_gaps);
    if (input_stalls != 0) $fatal(1, "%0d input stalls at full rate", input_stalls);

    $display("beats %0d blocks %0d lines %0d cycles %0d", beats_checked, blocks_checked,
             lines_checked, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
