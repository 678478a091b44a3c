// Unit testbench of the SD decoder against blocks decoded by the model.
module tb_msn_sd_decoder;
  import msn_pkg::*;
  import msn_sd_pkg::*;

  localparam int BLOCKS_MAX = 64;
  localparam int FRAMES_MAX = 192;
  localparam int CYCLES_MAX = 26000;
  localparam int SCHEDULE_MAX = 64;
  localparam int FIRST_BEAT = SD_FIRST_BEAT_MIN;  // frame start to the earliest beat of its block
  localparam int FAST = 124;
  localparam int OVERRUN_SPACING = 110;
  localparam int PACE_LEN = 3;
  localparam int PACE[PACE_LEN] = '{127, 127, 126};  // 126.7 cycles per frame
  localparam int FULL_LEN = 5;
  localparam int FULL[FULL_LEN] = '{102, 103, 102, 103, 103};  // full line rate, 102.6 cycles
  localparam int BURST_FRAMES = 20;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                          rst_n;
  logic                          srst;
  logic                          frame_start;
  logic                          sync;
  logic                          loss;
  logic                          beat_valid;
  logic     [SD_SOFT_BEAT_W-1:0] beat_data;
  rx_beat_t                      beat;
  logic                          beat_hdr_err;
  logic     [     LATENCY_W-1:0] beat_stamp;
  logic                          out_valid;
  logic     [        BEAT_W-1:0] out_data;
  rx_beat_t                      out_beat;
  logic                          out_hdr_err;
  logic     [     LATENCY_W-1:0] out_stamp;
  logic     [     CNT_ADD_W-1:0] corr_ones;
  logic     [     CNT_ADD_W-1:0] corr_zeros;
  logic                          uncorrectable;
  logic                          overrun;
  logic                          lof_frame;

  msn_sd_decoder dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst         (srst),
      .i_frame_start  (frame_start),
      .i_sync         (sync),
      .i_loss         (loss),
      .i_beat_valid   (beat_valid),
      .i_beat_data    (beat_data),
      .i_beat         (beat),
      .i_beat_hdr_err (beat_hdr_err),
      .i_beat_stamp   (beat_stamp),
      .o_beat_valid   (out_valid),
      .o_beat_data    (out_data),
      .o_beat         (out_beat),
      .o_beat_hdr_err (out_hdr_err),
      .o_beat_stamp   (out_stamp),
      .o_corr_ones    (corr_ones),
      .o_corr_zeros   (corr_zeros),
      .o_uncorrectable(uncorrectable),
      .o_overrun      (overrun),
      .o_lof_frame    (lof_frame)
  );

  // VECTORS
  logic [SD_SOFT_BEAT_W-1:0] soft_mem     [BLOCKS_MAX*SD_BEATS];
  logic [        BEAT_W-1:0] decoded_mem  [BLOCKS_MAX*SD_BEATS];
  logic [        BEAT_W-1:0] hard_mem     [BLOCKS_MAX*SD_BEATS];
  int                        exp_ones     [         BLOCKS_MAX];
  int                        exp_zeros    [         BLOCKS_MAX];
  int                        exp_uncorr   [         BLOCKS_MAX];
  int                        blocks;

  // model schedule of a line after a reset: frame start, passed, first output beat
  int                        sched_start  [       SCHEDULE_MAX];
  int                        sched_passed [       SCHEDULE_MAX];
  int                        sched_out    [       SCHEDULE_MAX];
  int                        sched_frames;

  task automatic load_vectors(string dir);
    int fd;
    int ones;
    int zeros;
    int bad;
    int start;
    int passed;
    int out;
    $readmemh({dir, "/soft.hex"}, soft_mem);
    $readmemh({dir, "/decoded.hex"}, decoded_mem);
    $readmemh({dir, "/hard.hex"}, hard_mem);
    fd = $fopen({dir, "/results.txt"}, "r");
    if (fd == 0) $fatal(1, "no vectors in %s", dir);
    blocks = 0;
    while ($fscanf(
        fd, "%d %d %d", ones, zeros, bad
    ) == 3 && blocks < BLOCKS_MAX) begin
      exp_ones[blocks]   = ones;
      exp_zeros[blocks]  = zeros;
      exp_uncorr[blocks] = bad;
      blocks++;
    end
    $fclose(fd);
    if (blocks == 0) $fatal(1, "no blocks in %s", dir);
    fd = $fopen({dir, "/schedule.txt"}, "r");
    if (fd == 0) $fatal(1, "no schedule in %s", dir);
    sched_frames = 0;
    while ($fscanf(
        fd, "%d %d %d", start, passed, out
    ) == 3 && sched_frames < SCHEDULE_MAX) begin
      sched_start[sched_frames]  = start;
      sched_passed[sched_frames] = passed;
      sched_out[sched_frames]    = out;
      sched_frames++;
    end
    $fclose(fd);
    if (sched_frames < 2) $fatal(1, "no schedule in %s", dir);
  endtask

  // PLAN
  int frames;
  int frame_block    [FRAMES_MAX];
  int frame_start_at [FRAMES_MAX];
  bit frame_overrun  [FRAMES_MAX];
  bit frame_expected [FRAMES_MAX];  // must leave
  bit frame_may_drop [FRAMES_MAX];  // may leave or not, cut by a soft reset
  bit frame_hdr_err  [FRAMES_MAX];
  bit frame_seen     [FRAMES_MAX];
  int frame_out_at   [FRAMES_MAX];  // first output beat given by the model, or -1

  int plan_frame     [CYCLES_MAX];
  int plan_beat      [CYCLES_MAX];  // frame * 32 + beat, or -1
  bit plan_loss      [CYCLES_MAX];
  bit plan_no_sync   [CYCLES_MAX];
  bit plan_srst      [CYCLES_MAX];
  int cursor;
  int plan_end;
  int spacing_before;

  // A frame start less than FAST cycles after the one before is an overrun. The last beat comes at
  // the end of the frame, as on the line. In a frame shorter than FAST, or after an overrun, the
  // first beat comes as early as allowed, where it waits longest for a free buffer.
  function automatic void add_frame(int spacing, int beats_sent, bit expected);
    int id;
    int offsets[$];
    int pool[$];
    int pick;
    int gap;
    bit early;
    id = frames++;
    frame_block[id] = id % blocks;
    frame_start_at[id] = cursor;
    gap = (id > 0) ? cursor - frame_start_at[id-1] : FAST;
    frame_overrun[id] = gap == spacing_before && gap < FAST;
    early = spacing < FAST || frame_overrun[id];
    spacing_before = spacing;
    frame_expected[id] = expected;
    frame_may_drop[id] = 1'b0;
    frame_hdr_err[id] = ($urandom_range(0, 4) == 0);
    frame_seen[id] = 1'b0;
    frame_out_at[id] = -1;
    plan_frame[cursor] = id;
    // beats at random distinct offsets inside the frame
    for (int k = early ? 1 : 0; k < spacing - 2; k++) pool.push_back(k);
    if (early) offsets.push_back(0);
    offsets.push_back(spacing - 2);
    for (int b = offsets.size(); b < SD_BEATS; b++) begin
      pick = $urandom_range(0, pool.size() - 1);
      offsets.push_back(pool[pick]);
      pool.delete(pick);
    end
    offsets.sort();
    for (int b = 0; b < beats_sent; b++) begin
      plan_beat[cursor+FIRST_BEAT+offsets[b]] = id * SD_BEATS + b;
    end
    cursor += spacing;
  endfunction

  function automatic void add_paced(int count, bit expected);
    for (int k = 0; k < count; k++) add_frame(PACE[frames%PACE_LEN], SD_BEATS, expected);
  endfunction

  int loss_frame;
  int srst_at;
  int srst_cycles;

  function automatic void build_plan();
    for (int c = 0; c < CYCLES_MAX; c++) begin
      plan_frame[c] = -1;
      plan_beat[c] = -1;
      plan_loss[c] = 1'b0;
      plan_no_sync[c] = 1'b0;
      plan_srst[c] = 1'b0;
    end
    frames = 0;
    cursor = 20;

    // the model's schedule from the reset on, with a full-rate burst, where every block must pass
    // or be decoded and leave as the model says
    for (int n = 0; n < sched_frames; n++) begin
      add_frame((n + 1 < sched_frames) ? sched_start[n+1] - sched_start[n] : FAST, SD_BEATS, 1'b1);
      if (frame_overrun[frames-1] != (sched_passed[n] != 0))
        $fatal(1, "frame %0d: overrun differs from the model's schedule", frames - 1);
      frame_out_at[frames-1] = frame_start_at[frames-1] + sched_out[n] - sched_start[n];
    end

    // regular line at the minimum spacing, then at 200 Gb/s
    for (int k = 0; k < 12; k++) add_frame(FAST, SD_BEATS, 1'b1);
    add_paced(12, 1'b1);

    // overrun: the next frame start follows after 110 cycles
    add_paced(2, 1'b1);
    add_frame(OVERRUN_SPACING, SD_BEATS, 1'b1);
    add_paced(8, 1'b1);

    // sustained overrun: two decoded blocks at the minimum spacing hold the ticks back longest,
    // then a burst at full line rate and a return to the minimum spacing
    add_frame(FAST, SD_BEATS, 1'b1);
    add_frame(FAST, SD_BEATS, 1'b1);
    for (int k = 0; k < BURST_FRAMES; k++) add_frame(FULL[k%FULL_LEN], SD_BEATS, 1'b1);
    for (int k = 0; k < 6; k++) add_frame(FAST, SD_BEATS, 1'b1);

    // loss inside a block, then a new lock
    add_paced(4, 1'b1);
    loss_frame = frames;
    add_frame(PACE[0], 12, 1'b0);
    plan_loss[frame_start_at[loss_frame]+60] = 1'b1;
    for (int c = frame_start_at[loss_frame] + 60; c < frame_start_at[loss_frame] + 700; c++) begin
      plan_no_sync[c] = 1'b1;
    end
    cursor = frame_start_at[loss_frame] + 720;
    add_paced(8, 1'b1);

    // soft reset with traffic, and a frame in the first cycle after it
    add_paced(6, 1'b1);
    srst_at = cursor + 50;
    srst_cycles = 16;
    add_frame(PACE[0], SD_BEATS, 1'b0);
    for (int c = srst_at; c < srst_at + srst_cycles; c++) plan_srst[c] = 1'b1;
    for (int c = srst_at; c < CYCLES_MAX; c++) begin
      if (plan_beat[c] >= 0) plan_beat[c] = -1;
    end
    for (int f = 0; f < frames; f++) begin
      if (frame_expected[f] && frame_start_at[f] + SD_OUT_AGE + SD_BEATS >= srst_at) begin
        frame_expected[f] = 1'b0;
        frame_may_drop[f] = 1'b1;
      end
    end
    cursor = srst_at + srst_cycles;
    add_paced(8, 1'b1);

    // the line ends in a loss, so the last blocks leave on the flywheel
    plan_loss[cursor+FIRST_BEAT+10] = 1'b1;
    for (int c = cursor + FIRST_BEAT + 10; c < CYCLES_MAX; c++) plan_no_sync[c] = 1'b1;
    plan_end = cursor + SD_OUT_AGE + 300;
    if (plan_end >= CYCLES_MAX) $fatal(1, "plan of %0d cycles is too long", plan_end);
  endfunction

  // DRIVER
  int cycle;

  function automatic rx_beat_t beat_side(int frame, int index);
    rx_beat_t side;
    side = '0;
    side.first = index == 0;
    side.last = index == SD_BEATS - 1;
    side.linked = frame % 3 != 0;
    side.chain_start = frame % 7 == 0;
    side.mode = MODE_RESET_SD;
    side.mfi = MFI_W'(frame);
    side.row = ROW_W'(index * SD_ROWS);
    return side;
  endfunction

  task automatic drive(int c);
    int frame;
    int index;
    srst        <= plan_srst[c];
    frame_start <= plan_frame[c] >= 0;
    sync        <= !plan_no_sync[c];
    loss        <= plan_loss[c];
    beat_valid  <= 1'b0;
    beat_data   <= 'x;
    beat        <= 'x;
    if (plan_beat[c] >= 0) begin
      frame = plan_beat[c] / SD_BEATS;
      index = plan_beat[c] % SD_BEATS;
      beat_valid   <= 1'b1;
      beat_data    <= soft_mem[frame_block[frame]*SD_BEATS+index];
      beat         <= beat_side(frame, index);
      beat_hdr_err <= frame_hdr_err[frame];
      beat_stamp   <= LATENCY_W'(frame);
    end
  endtask

  // MONITOR
  int errors;
  int errors_shown;
  int checked_blocks;
  int overruns;
  int overruns_expected;
  int lof_frames;
  int out_frame;
  int out_index;
  int sum_ones;
  int sum_zeros;
  int uncorr_blocks;

  task automatic error(string text);
    errors++;
    if (errors <= errors_shown) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic monitor(int c);
    int block;
    logic [BEAT_W-1:0] expected;
    rx_beat_t side;
    if (overrun) begin
      overruns++;
      if (plan_frame[c] < 0 || !frame_overrun[plan_frame[c]])
        error("overrun at the wrong frame start");
    end
    if (lof_frame) lof_frames++;
    if (!out_valid) begin
      if (corr_ones != 0 || corr_zeros != 0 || uncorrectable) error("counter event without a beat");
      return;
    end
    if (out_beat.first) begin
      out_frame = int'(out_stamp);
      out_index = 0;
      sum_ones  = 0;
      sum_zeros = 0;
      if (out_frame >= frames || !(frame_expected[out_frame] || frame_may_drop[out_frame])) begin
        error($sformatf("block of frame %0d was not expected", out_frame));
        out_frame = -1;
      end else if (frame_seen[out_frame]) begin
        error($sformatf("block of frame %0d left twice", out_frame));
      end else if (frame_out_at[out_frame] >= 0 && c != frame_out_at[out_frame]) begin
        error($sformatf(
              "frame %0d: output in cycle %0d, the model's schedule gives %0d",
              out_frame,
              c,
              frame_out_at[out_frame]
              ));
      end else if (c - frame_start_at[out_frame] != SD_OUT_AGE) begin
        error($sformatf(
              "frame %0d: latency %0d, expected %0d",
              out_frame,
              c - frame_start_at[out_frame],
              SD_OUT_AGE
              ));
      end
    end
    if (out_frame < 0) return;
    block = frame_block[out_frame];
    expected = frame_overrun[out_frame] ? hard_mem[block*SD_BEATS+out_index]
                                        : decoded_mem[block*SD_BEATS+out_index];
    side = beat_side(out_frame, out_index);
    side.uncorrectable = frame_overrun[out_frame] || exp_uncorr[block] != 0;
    if (out_data !== expected)
      error($sformatf("frame %0d beat %0d: data differs", out_frame, out_index));
    if (out_beat !== side) begin
      error($sformatf(
            "frame %0d beat %0d: sideband %h, expected %h", out_frame, out_index, out_beat, side));
    end
    if (out_hdr_err !== frame_hdr_err[out_frame] || out_stamp !== LATENCY_W'(out_frame)) begin
      error($sformatf("frame %0d beat %0d: header error or stamp differs", out_frame, out_index));
    end
    sum_ones += int'(corr_ones);
    sum_zeros += int'(corr_zeros);
    if (uncorrectable !== (out_beat.last && side.uncorrectable))
      error("uncorrectable event differs");
    if (out_beat.last) begin
      if (frame_overrun[out_frame] ? (sum_ones != 0 || sum_zeros != 0)
                                   : (sum_ones != exp_ones[block] || sum_zeros != exp_zeros[block])) begin
        error($sformatf(
              "frame %0d: counts %0d/%0d, expected %0d/%0d",
              out_frame,
              sum_ones,
              sum_zeros,
              exp_ones[block],
              exp_zeros[block]
              ));
      end
      frame_seen[out_frame] = 1'b1;
      checked_blocks++;
      if (side.uncorrectable) uncorr_blocks++;
      out_frame = -1;
    end else begin
      out_index++;
    end
  endtask

  // SEQUENCE
  initial begin
    int seed;
    string dir;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", dir)) dir = "vectors";
    if (!$value$plusargs("errors_shown=%d", errors_shown)) errors_shown = 20;
    void'($urandom(seed));
    load_vectors(dir);
    build_plan();
    errors = 0;
    checked_blocks = 0;
    overruns = 0;
    lof_frames = 0;
    uncorr_blocks = 0;
    out_frame = -1;

    rst_n = 1'b0;
    srst = 1'b0;
    frame_start = 1'b0;
    sync = 1'b0;
    loss = 1'b0;
    beat_valid = 1'b0;
    beat_hdr_err = 1'b0;
    beat_stamp = '0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // Cycle c is driven after the edge that opens it and checked at the edge that closes it.
    for (cycle = 0; cycle < plan_end; cycle++) begin
      drive(cycle);
      @(posedge clk);
      if (plan_srst[cycle] && out_frame >= 0) out_frame = -1;
      monitor(cycle);
    end

    for (int f = 0; f < frames; f++) begin
      if (frame_expected[f] && !frame_seen[f])
        error($sformatf("block of frame %0d did not leave", f));
    end
    overruns_expected = 0;
    for (int f = 0; f < frames; f++) overruns_expected += int'(frame_overrun[f]);
    if (overruns != overruns_expected)
      error($sformatf("%0d overrun events, expected %0d", overruns, overruns_expected));
    if (lof_frames == 0) error("no frame counted out of sync after the loss");
    if (uncorr_blocks == 0) error("no uncorrectable block checked");

    $display("%0d blocks checked, %0d uncorrectable, %0d overrun, %0d frames out of sync",
             checked_blocks, uncorr_blocks, overruns, lof_frames);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
