// Unit testbench of the receive aligner against a model of the alignment rules.
module tb_msn_rx_aligner;
  import msn_pkg::*;

  localparam int WORD_BITS = HD_LINE_W;
  localparam longint LINE_WORD = longint'(WORD_BITS);  // word width for line bit arithmetic
  localparam int LATENCY = 5;
  localparam int LOSS_BAD = 5;
  localparam int MAX_CYCLES = 4_000_000;
  localparam int ROT_W = 2;

  typedef logic [WORD_BITS-1:0] word_t;

  typedef struct {
    word_t  raw;
    word_t  clean;
    longint base;   // line bit of word bit 0, counted since the start of the stream
    int     cycle;
  } sent_t;

  typedef struct {
    bit frame_start;
    int frame_pos;
    bit loss;
    bit gained;
  } expect_t;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic srst;
  word_t line_data;
  logic line_valid;
  logic [TOL_W-1:0] tol;
  logic len_update;
  m_sel_e len_m_sel;

  word_t out_data;
  logic out_valid;
  logic out_frame_start;
  logic [LINE_POS_W-1:0] out_frame_pos;
  logic out_sync;
  m_sel_e out_m_sel;
  align_state_e out_state;
  logic [ROT_W-1:0] out_rotation;
  logic out_loss;
  logic out_sync_gained;

  always #1 clk = ~clk;

  msn_rx_aligner #(
      .BUILD_SD(1'b0)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_srst       (srst),
      .i_line_data  (line_data),
      .i_line_valid (line_valid),
      .i_tol        (tol),
      .i_len_update (len_update),
      .i_len_m_sel  (len_m_sel),
      .o_data       (out_data),
      .o_valid      (out_valid),
      .o_frame_start(out_frame_start),
      .o_frame_pos  (out_frame_pos),
      .o_sync       (out_sync),
      .o_m_sel      (out_m_sel),
      .o_state      (out_state),
      .o_rotation   (out_rotation),
      .o_loss       (out_loss),
      .o_sync_gained(out_sync_gained)
  );

  // LINE FORMAT
  localparam logic [63:0] PATTERN = 64'h855E_AFFD_8042_8E3A;  // header bits 0 to 63, bit 0 first

  function automatic int frame_len(int m_sel);
    int m = 256 + 64 * m_sel;
    return 128 + m * m;
  endfunction

  // Channel rotation by 90 degrees, (I, Q) -> (NOT Q, I), applied count times to every symbol.
  function automatic word_t channel_turn(word_t word, int count);
    word_t turned = word;
    for (int step = 0; step < count % 4; step++) begin
      for (int symbol = 0; symbol < WORD_BITS / 2; symbol++) begin
        logic in_phase = turned[2*symbol];
        logic quadrature = turned[2*symbol+1];
        turned[2*symbol]   = ~quadrature;
        turned[2*symbol+1] = in_phase;
      end
    end
    return turned;
  endfunction

  function automatic logic [63:0] turn64(logic [63:0] bits, int count);
    word_t wide = '0;
    wide[63:0] = bits;
    wide = channel_turn(wide, count);
    return wide[63:0];
  endfunction

  // LINE GENERATOR
  int gen_m;  // m select of the frame being sent
  int gen_len;
  int gen_pos;  // position of the next bit in its frame
  int gen_frame;  // frame 0 is the first whole frame of a stream
  int gen_rot;
  int gen_change_frame;
  int gen_change_m;
  int gen_insert;  // random bits still to insert (slip forward)
  int gen_drop;  // frame bits still to drop (slip back)
  longint gen_line;  // line bit of the next bit produced
  logic [63:0] gen_err[int];  // alignment word errors per frame
  bit gen_random_errors;
  logic [63:0] gen_put[longint];  // line bits written over the rotated stream, by first bit
  logic [31:0] gen_random;
  int gen_random_left;
  int gen_err_tol;

  longint truth_pos[$];
  int truth_m[$];
  int truth_index[longint];
  int word_cycle[longint];

  int cycle;

  function automatic bit random_bit();
    bit value;
    if (gen_random_left == 0) begin
      gen_random = $urandom;
      gen_random_left = 32;
    end
    value = gen_random[0];
    gen_random = gen_random >> 1;
    gen_random_left--;
    return value;
  endfunction

  function automatic logic [63:0] error_mask(int count);
    logic [63:0] mask = '0;
    int ones = 0;
    while (ones < count) begin
      mask[$urandom_range(63, 0)] = 1'b1;
      ones = $countones(mask);
    end
    return mask;
  endfunction

  function automatic void gen_new_frame();
    gen_pos = 0;
    gen_frame++;
    if (gen_frame == gen_change_frame) begin
      gen_m = gen_change_m;
    end
    gen_len = frame_len(gen_m);
    if (gen_random_errors && !gen_err.exists(gen_frame)) begin
      int roll = $urandom_range(99, 0);
      if (roll < 8) begin
        gen_err[gen_frame] = error_mask(gen_err_tol + 1 + $urandom_range(3, 0));
      end else if (roll < 50) begin
        gen_err[gen_frame] = error_mask($urandom_range(gen_err_tol, 0));
      end
    end
  endfunction

  function automatic bit frame_bit();
    bit value;
    if (gen_pos < 64) begin
      value = PATTERN[gen_pos];
      if (gen_err.exists(gen_frame)) begin
        value ^= gen_err[gen_frame][gen_pos];
      end
    end else begin
      value = random_bit();
    end
    gen_pos++;
    if (gen_pos == gen_len) begin
      gen_new_frame();
    end
    return value;
  endfunction

  function automatic bit line_bit();
    if (gen_insert > 0) begin
      gen_insert--;
      return random_bit();
    end
    while (gen_drop > 0) begin
      void'(frame_bit());
      gen_drop--;
    end
    if (gen_pos == 0) begin
      truth_index[gen_line] = truth_pos.size();
      truth_pos.push_back(gen_line);
      truth_m.push_back(gen_m);
    end
    return frame_bit();
  endfunction

  function automatic void gen_word(output word_t raw, output word_t clean, output longint base);
    base = gen_line;
    for (int idx = 0; idx < WORD_BITS; idx++) begin
      clean[idx] = line_bit();
      gen_line++;
    end
    raw = channel_turn(clean, gen_rot);
    foreach (gen_put[at]) begin
      if (at + 64 > base && at < base + LINE_WORD) begin
        for (int idx = 0; idx < WORD_BITS; idx++) begin
          longint offset = base + longint'(idx) - at;
          if (offset >= 0 && offset < 64) begin
            raw[idx] = gen_put[at][offset[5:0]];
          end
        end
      end
    end
    word_cycle[base/LINE_WORD] = cycle;
  endfunction

  // New stream whose frame 0 starts at line bit lead.
  function automatic void gen_start(int m_sel, int rot, int lead);
    gen_m = m_sel;
    gen_len = frame_len(m_sel);
    gen_pos = gen_len - lead;
    gen_frame = -1;
    gen_rot = rot;
    gen_change_frame = -1;
    gen_insert = 0;
    gen_drop = 0;
    gen_line = 0;
    gen_err.delete();
    gen_random_errors = 1'b0;
    gen_put.delete();
    gen_random_left = 0;
    truth_pos.delete();
    truth_m.delete();
    truth_index.delete();
    word_cycle.delete();
    if (lead == 0) begin
      gen_new_frame();
    end
  endfunction

  // REFERENCE MODEL
  // Written from the alignment rules on line bit positions, independent of the word pipeline.
  // Hunt takes alignment words that end at or after model_hunt_from, which after a failed
  // presync or a loss is the first one that starts in the next word.
  align_state_e model_state;
  int model_rot;
  int model_try;
  longint model_anchor;
  longint model_next_end;
  longint model_hunt_from;
  int model_bad;
  int model_frame_m;
  bit model_pending;
  int model_pending_m;
  longint model_words;
  logic [63:0] model_slide[4];
  int model_tol;

  function automatic void model_reset();
    model_state = ALIGN_HUNT;
    model_rot = 0;
    model_try = 0;
    model_bad = 0;
    model_frame_m = int'(M_512);
    model_pending = 1'b0;
    model_words = 0;
    model_hunt_from = 63;
    model_next_end = -1;
  endfunction

  function automatic bit two_of_four(logic [63:0] bits);
    int parts = 0;
    for (int part = 0; part < 4; part++) begin
      if (bits[16*part+:16] == PATTERN[16*part+:16]) begin
        parts++;
      end
    end
    return parts >= 2;
  endfunction

  function automatic word_t model_derotate(word_t raw, int rot);
    return channel_turn(raw, 4 - rot);
  endfunction

  function automatic void model_word(input word_t raw, output expect_t result, output word_t data);
    longint base = model_words * LINE_WORD;
    word_t derotated[4];
    longint start_seen = -1;
    int start_m = 0;

    result = '{default: 0};
    for (int rot = 0; rot < 4; rot++) begin
      derotated[rot] = model_derotate(raw, rot);
    end

    for (int idx = 0; idx < WORD_BITS; idx++) begin
      longint last_bit = base + longint'(idx);
      for (int rot = 0; rot < 4; rot++) begin
        model_slide[rot] = {derotated[rot][idx], model_slide[rot][63:1]};
      end

      if (model_state == ALIGN_SYNC && last_bit == model_next_end) begin
        longint start = last_bit - 63;
        int m_sel = (start >= base && model_pending) ? model_pending_m : model_frame_m;
        if ($countones(model_slide[model_rot] ^ PATTERN) <= model_tol) begin
          model_bad = 0;
        end else begin
          model_bad++;
        end
        if (model_bad == LOSS_BAD) begin
          model_state = ALIGN_HUNT;
          model_bad = 0;
          model_hunt_from = base + LINE_WORD + 63;
          result.loss = 1'b1;
        end else begin
          model_next_end = last_bit + longint'(frame_len(m_sel));
          if (start >= base) begin
            start_seen = start;
            start_m = m_sel;
          end
        end
      end else if (model_state == ALIGN_PRESYNC && last_bit == model_next_end) begin
        if ($countones(model_slide[model_rot] ^ PATTERN) <= model_tol) begin
          model_state = ALIGN_SYNC;
          model_bad = 0;
          model_frame_m = model_try;
          model_next_end = last_bit + longint'(frame_len(model_try));
          result.gained = 1'b1;
          if (last_bit - 63 >= base) begin
            start_seen = last_bit - 63;
            start_m = model_try;
          end
        end else if (model_try == int'(M_512)) begin
          model_state = ALIGN_HUNT;
          model_hunt_from = base + LINE_WORD + 63;
        end else begin
          model_try++;
          model_next_end = model_anchor + longint'(frame_len(model_try));
        end
      end

      if (model_state == ALIGN_HUNT && last_bit >= model_hunt_from) begin
        for (int rot = 0; rot < 4; rot++) begin
          if (two_of_four(model_slide[rot])) begin
            model_state = ALIGN_PRESYNC;
            model_rot = rot;
            model_anchor = last_bit;
            model_try = 0;
            model_next_end = last_bit + longint'(frame_len(0));
            break;
          end
        end
      end
    end

    // frame whose alignment word ends in the next word
    if (model_state == ALIGN_SYNC && start_seen < 0 && model_next_end - 63 < base + LINE_WORD) begin
      start_seen = model_next_end - 63;
      start_m = model_pending ? model_pending_m : model_frame_m;
    end
    if (model_state == ALIGN_SYNC && start_seen >= 0) begin
      result.frame_start = 1'b1;
      result.frame_pos = int'(start_seen - base);
      model_frame_m = start_m;
      model_pending = 1'b0;
    end
    if (model_state != ALIGN_SYNC) begin
      model_pending = 1'b0;
    end

    data = (model_state == ALIGN_SYNC || result.loss) ? model_derotate(raw, model_rot) : raw;
    model_words++;
  endfunction

  // DRIVER AND MONITOR
  sent_t sent[$];
  int gap_pct;  // idle line cycles in percent
  int idle_left;
  bit idle_after_straddle;  // idle cycles inside every alignment word that straddles
  int srst_left;
  bit line_in_srst;  // line keeps running while the aligner is in soft reset
  int pulse_cycle;
  int pulse_m;

  bit check_starts;  // flagged frame starts must be true ones
  bit check_clean;  // words in sync must equal the line before the channel
  int last_truth;
  int gains;
  int losses;
  int last_gain_cycle;
  int last_loss_cycle;
  longint last_gain_word;
  int starts_seen;
  int len_arm_frame;  // truth frame whose start output schedules the pulse
  int len_arm_delay;
  int len_arm_m;

  // LOCK TIMES
  typedef enum int {
    LOCK_FIRST,      // from the first alignment word, which is usable
    LOCK_SECOND,     // from the first alignment word, which hunt cannot take
    LOCK_AFTER_LOSS  // from the loss to the new sync
  } lock_kind_e;

  lock_kind_e lock_kind[$];
  int lock_m[$];
  int lock_cycles[$];

  function automatic void fail(string reason);
    $fatal(1, "cycle %0d: %s", cycle, reason);
  endfunction

  task automatic monitor();
    expect_t expected;
    word_t   data;

    if (sent.size() > 0 && cycle - sent[0].cycle > LATENCY) begin
      fail("line word not output within the latency");
    end

    if (out_valid) begin
      sent_t word;
      if (sent.size() == 0) begin
        fail("output word without input word");
      end
      word = sent.pop_front();
      if (cycle - word.cycle != LATENCY) begin
        fail($sformatf("latency %0d, expected %0d", cycle - word.cycle, LATENCY));
      end
      model_word(word.raw, expected, data);

      if (out_data !== data) fail("o_data differs from the model");
      if (out_frame_start !== expected.frame_start) begin
        fail($sformatf("o_frame_start %0b, model %0b", out_frame_start, expected.frame_start));
      end
      if (expected.frame_start && int'(out_frame_pos) != expected.frame_pos) begin
        fail($sformatf("o_frame_pos %0d, model %0d", out_frame_pos, expected.frame_pos));
      end
      if (out_loss !== expected.loss) fail("o_loss differs from the model");
      if (out_sync_gained !== expected.gained) fail("o_sync_gained differs from the model");

      if (out_sync && check_clean && out_data !== word.clean) begin
        fail("word in sync is not derotated to the sent line");
      end

      if (out_sync_gained) begin
        gains++;
        last_gain_cycle = cycle;
        last_gain_word = word.base / LINE_WORD;
        last_truth = -1;
      end
      if (out_loss) begin
        losses++;
        last_loss_cycle = cycle;
      end

      if (out_frame_start) begin
        longint position = word.base + longint'(out_frame_pos);
        starts_seen++;
        if (check_starts) begin
          int index;
          if (!truth_index.exists(position)) begin
            fail($sformatf("frame start at line bit %0d is not a sent frame", position));
          end
          index = truth_index[position];
          if (int'(out_m_sel) != truth_m[index]) begin
            fail($sformatf("o_m_sel %0d, frame has %0d", out_m_sel, truth_m[index]));
          end
          if (last_truth >= 0 && index != last_truth + 1) begin
            fail($sformatf("frame start skips from frame %0d to %0d", last_truth, index));
          end
          last_truth = index;
          if (index == len_arm_frame) begin
            pulse_cycle = cycle + len_arm_delay;
            pulse_m = len_arm_m;
            len_arm_frame = -1;
          end
        end
      end
    end else if (out_frame_start || out_loss || out_sync_gained) begin
      fail("pulse without o_valid");
    end

    if (out_state !== model_state) begin
      fail($sformatf("o_state %0d, model %0d", out_state, model_state));
    end
    if (out_sync !== (model_state == ALIGN_SYNC)) fail("o_sync differs from the model");
    if (int'(out_rotation) != model_rot) begin
      fail($sformatf("o_rotation %0d, model %0d", out_rotation, model_rot));
    end
    if (int'(out_m_sel) != model_frame_m) begin
      fail($sformatf("o_m_sel %0d, model %0d", out_m_sel, model_frame_m));
    end
  endtask

  task automatic drive();
    word_t  raw;
    word_t  clean;
    longint base;

    line_data  = {WORD_BITS / 32{$urandom}};
    line_valid = 1'b0;
    len_update = 1'b0;
    len_m_sel  = m_sel_e'($urandom_range(4, 0));

    if (srst_left > 0) begin
      srst = 1'b1;
      srst_left--;
      sent.delete();
      model_reset();
      model_tol = int'(tol);
      if (line_in_srst && $urandom_range(99, 0) >= gap_pct) begin
        gen_word(raw, clean, base);
        line_data  = raw;
        line_valid = 1'b1;
      end
    end else begin
      srst = 1'b0;
      if (idle_left > 0) begin
        idle_left--;
      end else if ($urandom_range(99, 0) >= gap_pct) begin
        gen_word(raw, clean, base);
        line_data  = raw;
        line_valid = 1'b1;
        sent.push_back('{raw: raw, clean: clean, base: base, cycle: cycle});
        if (idle_after_straddle && truth_pos.size() > 0 && truth_pos[$] > base + LINE_WORD - 64) begin
          idle_left = $urandom_range(3, 1);
        end
      end
    end

    // The deframer only asks for a new length while in sync.
    if (pulse_cycle == cycle && model_state == ALIGN_SYNC) begin
      len_update      = 1'b1;
      len_m_sel       = m_sel_e'(pulse_m);
      model_pending   = 1'b1;
      model_pending_m = pulse_m;
    end
  endtask

  // One process samples and drives every cycle, and the tests wait on it.
  event stepped;
  bit   running = 1'b0;

  always @(negedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > MAX_CYCLES) begin
        fail("watchdog: too many cycles");
      end
      monitor();
      drive();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic run(int count);
    repeat (count) step();
  endtask

  task automatic run_until_sync(int limit);
    int start = cycle;
    while (!out_sync) begin
      if (cycle - start > limit) fail("no sync within the limit");
      step();
    end
  endtask

  task automatic run_until_loss(int limit);
    int start = losses;
    int begin_cycle = cycle;
    while (losses == start) begin
      if (cycle - begin_cycle > limit) fail("no loss within the limit");
      step();
    end
  endtask

  // Runs until the start of truth frame index has been output.
  task automatic run_to_frame(int index);
    int begin_cycle = cycle;
    while (last_truth < index) begin
      if (cycle - begin_cycle > (40 * 220 + 400) * 100 / (100 - gap_pct)) begin
        fail("frame never output");
      end
      step();
    end
  endtask

  task automatic run_frames(int count);
    int start = starts_seen;
    int begin_cycle = cycle;
    while (starts_seen < start + count) begin
      if (cycle - begin_cycle > (count * 220 + 400) * 100 / (100 - gap_pct)) fail("frames stopped");
      step();
    end
  endtask

  // Soft reset with the line idle, then a new stream.
  task automatic restart(int m_sel, int rot, int lead, int gaps);
    gap_pct = 0;
    line_in_srst = 1'b0;
    srst_left = 2;
    run(2);
    gen_start(m_sel, rot, lead);
    gap_pct = gaps;
    check_starts = 1'b1;
    check_clean = 1'b1;
    last_truth = -1;
    len_arm_frame = -1;
  endtask

  function automatic int frame_cycles(int m_sel, int periods);
    return (periods * frame_len(m_sel) + WORD_BITS - 1) / WORD_BITS;
  endfunction

  // Lock time from the input of the word that completes alignment word first_frame.
  function automatic int lock_time(int first_frame);
    longint last_bit = truth_pos[first_frame] + 63;
    return last_gain_cycle - word_cycle[last_bit/LINE_WORD];
  endfunction

  function automatic void record_lock(lock_kind_e kind, int m_sel, int time_cycles, int periods);
    int bound = frame_cycles(m_sel, periods) + LATENCY;
    if (time_cycles > bound) begin
      fail($sformatf("%s: lock took %0d cycles, bound %0d", kind.name(), time_cycles, bound));
    end
    lock_kind.push_back(kind);
    lock_m.push_back(m_sel);
    lock_cycles.push_back(time_cycles);
  endfunction

  // TESTS
  // Each offset is used once for the hunted frame and once for the frame that confirms it.
  task automatic test_lock_sweep();
    int runs = 0;

    int offsets  [$] = '{0, 1, 62, 63, 64, 1215, 1216, 1217, 1279};
    repeat (4) offsets.push_back($urandom_range(WORD_BITS - 1, 0));
    for (int rot = 0; rot < 4; rot++) begin
      foreach (offsets[idx]) begin
        for (int confirming = 0; confirming < 2; confirming++) begin
          int m_sel = runs % NUM_M;
          int shift = confirming * (frame_len(m_sel) % WORD_BITS);
          int lead_words = (rot + confirming) % 3;
          int lead = (offsets[idx] - shift + WORD_BITS) % WORD_BITS + WORD_BITS * lead_words;
          restart(m_sel, rot, lead, 0);
          run_until_sync(frame_cycles(m_sel, 2) + 40);
          if (int'(out_rotation) != rot) fail("locked to the wrong rotation");
          if (confirming == 1) begin
            bit start_here = offsets[idx] <= WORD_BITS - 64;
            bit pos_wrong = start_here && int'(out_frame_pos) != offsets[idx];
            if (out_frame_start != start_here || pos_wrong) begin
              fail($sformatf("confirming frame at %0d not marked", offsets[idx]));
            end
          end
          record_lock(LOCK_FIRST, m_sel, lock_time(0), 1);
          run_frames(3);
          runs++;
        end
      end
    end
    $display("lock sweep: %0d runs, every rotation and offset", runs);
  endtask

  task automatic test_straddle_270();
    // frame 0 straddles, then frame 1 straddles and confirms
    for (int variant = 0; variant < 2; variant++) begin
      int lead = (variant == 0) ? WORD_BITS + 1250 : WORD_BITS + 866;
      int straddled = 0;
      restart(int'(M_256), 3, lead, 0);
      run_until_sync(frame_cycles(int'(M_256), 2) + 40);
      record_lock(LOCK_FIRST, int'(M_256), lock_time(0), 1);
      if (out_rotation != 2'd3) fail("straddle: wrong rotation");
      for (int frame = 0; frame < 12; frame++) begin
        run_frames(1);
        if (out_frame_pos > LINE_POS_W'(WORD_BITS - 64)) begin
          straddled++;
        end
      end
      if (straddled == 0) fail("straddle: no straddling frame in sync");
      if (losses != 0) fail("straddle: loss");
    end
    $display("straddle under 270 degrees: passed");
  endtask

  task automatic test_hunt_rules();
    logic [63:0] rotated[4];
    // rotation of parts 0 and 1, rotation of parts 2 and 3, rotation that must win
    int cases[4][3] = '{'{0, 1, 0}, '{1, 2, 1}, '{2, 3, 2}, '{3, 0, 0}};
    for (int rot = 0; rot < 4; rot++) begin
      rotated[rot] = turn64(PATTERN, rot);
    end

    // two damaged parts still hunt, three do not
    for (int damaged = 2; damaged <= 3; damaged++) begin
      int m_sel = $urandom_range(4, 0);
      restart(m_sel, $urandom_range(3, 0), WORD_BITS + $urandom_range(WORD_BITS - 1, 0), 0);
      gen_err[0] = '0;
      for (int part = 0; part < damaged; part++) begin
        gen_err[0][16*part+$urandom_range(15, 0)] = 1'b1;
      end
      run_until_sync(frame_cycles(m_sel, 3) + 40);
      if (damaged == 2) begin
        record_lock(LOCK_FIRST, m_sel, lock_time(0), 1);
      end else begin
        record_lock(LOCK_SECOND, m_sel, lock_time(0), 2);
      end
      if ((lock_time(0) > frame_cycles(m_sel, 1) + LATENCY) != (damaged == 3)) begin
        fail($sformatf("%0d damaged parts: wrong hunt", damaged));
      end
    end

    // a position that matches under two rotations takes the lower one
    foreach (cases[idx]) begin
      int winner = cases[idx][2];
      int lead = WORD_BITS + 2 * $urandom_range(600, 0);
      restart(int'(M_256), winner, lead, 0);
      gen_put[longint'(lead)] = {rotated[cases[idx][1]][63:32], rotated[cases[idx][0]][31:0]};
      while (out_state == ALIGN_HUNT) step();
      if (int'(out_rotation) != winner) begin
        fail($sformatf("hunt order: rotation %0d taken, expected %0d", out_rotation, winner));
      end
      run_until_sync(frame_cycles(int'(M_256), 2) + 40);
      if (int'(out_rotation) != winner) fail("hunt order: wrong lock");
    end

    // candidates reaching into the word before the first one are not taken
    begin
      int lead = 2 * WORD_BITS + 300;
      restart(int'(M_256), 0, lead, 0);
      gen_put[-32] = PATTERN;
      step();
      run(LATENCY);
      if (out_state != ALIGN_HUNT) fail("hunt took a candidate from before the first word");
      run_until_sync(frame_cycles(int'(M_256), 2) + 40);
      record_lock(LOCK_FIRST, int'(M_256), lock_time(0), 1);
    end

    // an earlier candidate wins over a later one in the same word
    begin
      int lead = WORD_BITS + 700;
      restart(int'(M_320), 0, lead, 0);
      gen_put[longint'(lead)-64'd10] = {rotated[3][63:32] ^ 32'h0001_0001, rotated[3][31:0]};
      while (out_state == ALIGN_HUNT) step();
      if (out_rotation != 2'd3) fail("earliest candidate not taken");
      run_until_sync(frame_cycles(int'(M_512), 2) + frame_cycles(int'(M_320), 2) + 40);
      if (out_rotation != 2'd0) fail("no lock after a false hunt");
    end
    // after a failed presync, hunt resumes with words that start in the next line word
    begin
      longint anchor = 2000;
      longint last_check = anchor + 63 + longint'(frame_len(int'(M_512)));
      longint next_word = (last_check / LINE_WORD + 1) * LINE_WORD;
      restart(int'(M_512), 0, 9000, 0);
      for (int frame = 0; frame < 8; frame++) begin
        gen_err[frame] = {4{16'h0F0F}};
      end
      gen_put[anchor] = PATTERN;
      gen_put[last_check-53] = rotated[2];  // ends in the checked word, after the check
      gen_put[next_word-30] = rotated[1];  // starts in the checked word
      gen_put[next_word+100] = PATTERN;
      while (out_state == ALIGN_HUNT) step();
      while (out_state == ALIGN_PRESYNC) step();
      while (out_state == ALIGN_HUNT) step();
      if (out_rotation != 2'd0 || cycle != word_cycle[next_word/LINE_WORD] + LATENCY) begin
        fail($sformatf("hunt after a failed presync took rotation %0d", out_rotation));
      end
    end
    $display("hunt rules: passed");
  endtask

  // Four bad alignment words, a good one, then five bad ones.
  task automatic test_loss_count();
    for (int trial = 0; trial < 3; trial++) begin
      int m_sel = $urandom_range(4, 0);
      int rot = $urandom_range(3, 0);
      int first;
      int expect_cycle;
      longint loss_word;
      restart(m_sel, rot, $urandom_range(3 * WORD_BITS, 0), 0);
      run_until_sync(frame_cycles(m_sel, 2) + 40);
      first = gen_frame + 2;
      for (int frame = first; frame < first + 4; frame++) begin
        gen_err[frame] = error_mask(int'(tol) + 1);
      end
      for (int frame = first + 5; frame < first + 10; frame++) begin
        gen_err[frame] = error_mask(int'(tol) + 1 + trial);
      end

      // an alignment word that starts in the loss word is not hunted
      loss_word = (truth_pos[0] + (longint'(first) + 64'd9) * longint'(frame_len(m_sel)) + 63) /
          LINE_WORD;
      gen_put[(loss_word+1)*LINE_WORD-20] = turn64(PATTERN, (rot + 1) % 4);
      run_to_frame(first + 6);
      if (losses != 0) fail("loss after four bad words");
      run_until_loss(frame_cycles(m_sel, 4));
      expect_cycle = word_cycle[(truth_pos[first+9]+63)/LINE_WORD] + LATENCY;
      if (last_loss_cycle != expect_cycle) begin
        fail($sformatf("loss at %0d, expected %0d", last_loss_cycle, expect_cycle));
      end
      run_until_sync(frame_cycles(m_sel, 2) + 40);
      record_lock(LOCK_AFTER_LOSS, m_sel, last_gain_cycle - last_loss_cycle, 2);
      run_frames(2);
      losses = 0;
    end
    $display("loss after exactly five bad words: passed");
  endtask

  task automatic test_tolerance();
    int tolerances[3] = '{0, 6, 15};
    foreach (tolerances[idx]) begin
      int m_sel = $urandom_range(4, 0);
      int first;
      losses = 0;
      tol = 4'(tolerances[idx]);
      restart(m_sel, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), 0);

      // presync takes a word with TOL errors
      gen_err[1] = error_mask(tolerances[idx]);
      run_until_sync(frame_cycles(m_sel, 2) + 40);
      if (lock_time(0) > frame_cycles(m_sel, 1) + LATENCY) fail("presync refused TOL errors");

      // TOL errors keep sync, TOL + 1 count as bad
      first = gen_frame + 2;
      for (int frame = first; frame < first + 8; frame++) begin
        gen_err[frame] = error_mask(tolerances[idx]);
      end
      for (int frame = first + 8; frame < first + 13; frame++) begin
        gen_err[frame] = error_mask(tolerances[idx] + 1);
      end
      run_to_frame(first + 9);
      if (losses != 0) fail("loss with TOL errors");
      run_until_loss(frame_cycles(m_sel, 5));
      if (last_loss_cycle != word_cycle[(truth_pos[first+12]+63)/LINE_WORD] + LATENCY) begin
        fail("TOL + 1 errors: loss not at the fifth word");
      end

      // presync refuses TOL + 1 errors
      restart(m_sel, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), 0);
      gen_err[1] = error_mask(tolerances[idx] + 1);
      run_until_sync(frame_cycles(int'(M_512), 2) + frame_cycles(m_sel, 3) + 40);
      if (lock_time(0) <= frame_cycles(m_sel, 1) + LATENCY) fail("presync took TOL + 1 errors");
    end
    tol = 4'(6);
    losses = 0;
    $display("tolerance at 0, 6 and 15: passed");
  endtask

  task automatic test_slip();
    int slips[$] = '{1, -1, 2, -3, -20, -40, 63, -64, -100, 640, -1279};
    foreach (slips[idx]) begin
      int m_sel = $urandom_range(4, 0);
      losses = 0;
      restart(m_sel, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), 0);
      run_until_sync(frame_cycles(m_sel, 2) + 40);
      run_frames(2);
      run($urandom_range(frame_cycles(m_sel, 1) - 1, 1));
      if (slips[idx] > 0) begin
        gen_insert = slips[idx];
      end else begin
        gen_drop = -slips[idx];
      end
      check_starts = 1'b0;
      run_until_loss(frame_cycles(m_sel, 7));
      check_starts = 1'b1;
      last_truth   = -1;
      run_until_sync(frame_cycles(m_sel, 2) + 40);
      record_lock(LOCK_AFTER_LOSS, m_sel, last_gain_cycle - last_loss_cycle, 2);
      run_frames(4);
      if (losses != 1) fail("slip: more than one loss");
    end
    losses = 0;
    $display("bit slip and relock: passed");
  endtask

  task automatic test_gaps();
    for (int trial = 0; trial < 6; trial++) begin
      int m_sel = $urandom_range(4, 0);
      int gaps = (trial % 2 == 0) ? 30 : 70;
      int first;
      int periods;
      int lead = WORD_BITS * $urandom_range(2, 0) + WORD_BITS - $urandom_range(63, 1);
      losses = 0;
      restart(m_sel, $urandom_range(3, 0), lead, gaps);
      idle_after_straddle = 1'b1;
      run_until_sync(frame_cycles(m_sel, 2) * 5 + 100);
      periods = int'(last_gain_word - (truth_pos[0] + 63) / LINE_WORD);
      if (periods > frame_cycles(m_sel, 1)) fail("gaps: lock took more words than one frame");
      first = gen_frame + 2;
      for (int frame = first; frame < first + 5; frame++) gen_err[frame] = error_mask(7);
      run_until_loss(frame_cycles(m_sel, 7) * 5);
      run_until_sync(frame_cycles(m_sel, 2) * 5 + 100);
      run_frames(3);
    end
    idle_after_straddle = 1'b0;
    gap_pct = 0;
    losses = 0;
    $display("valid gaps: passed");
  endtask

  task automatic test_soft_reset();
    int lengths[4] = '{1, 2, 5, 9};
    foreach (lengths[idx]) begin
      int m_sel = $urandom_range(4, 0);
      longint first_word;
      int first_frame;
      restart(m_sel, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), (idx == 3) ? 40 : 0);
      run_until_sync(frame_cycles(m_sel, 2) * 3 + 40);
      run_frames(1);
      run($urandom_range(frame_cycles(m_sel, 1), 1));

      line_in_srst = 1'b1;
      srst_left = lengths[idx];
      run(lengths[idx]);
      gap_pct = 0;  // a word in the first cycle after the release
      first_word = gen_line / LINE_WORD;
      step();
      gap_pct = (idx == 3) ? 40 : 0;
      if (out_state != ALIGN_HUNT || out_valid) fail("soft reset: not back to hunt");
      for (int wait_cycle = 1; wait_cycle < LATENCY; wait_cycle++) begin
        step();
        if (out_valid || out_state != ALIGN_HUNT) begin
          fail("soft reset: output before the first new word");
        end
      end
      step();
      if (!out_valid) fail("soft reset: first word after the release not output");

      run_until_sync(frame_cycles(m_sel, 2) * 3 + 40);
      first_frame = 0;
      while (truth_pos[first_frame] < first_word * LINE_WORD) begin
        first_frame++;
      end
      if (idx != 3) record_lock(LOCK_FIRST, m_sel, lock_time(first_frame), 1);
      run_frames(2);
    end
    gap_pct = 0;
    $display("soft reset mid-stream: passed");
  endtask

  task automatic test_len_update();
    int pairs[4][2] = '{'{4, 0}, '{0, 4}, '{2, 3}, '{1, 1}};
    foreach (pairs[idx]) begin
      int from_m = pairs[idx][0];
      int to_m = pairs[idx][1];
      int change;
      losses = 0;
      restart(from_m, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), 0);
      run_until_sync(frame_cycles(from_m, 2) + 40);
      change = gen_frame + 3;
      gen_change_frame = change;
      gen_change_m = to_m;
      len_arm_frame = change - 1;
      len_arm_m = to_m;
      case (idx)
        0: len_arm_delay = 0;
        1: len_arm_delay = frame_cycles(from_m, 1) - 2;  // last cycle before the start
        default: len_arm_delay = $urandom_range(frame_cycles(from_m, 1) - 2, 0);
      endcase
      run_frames(8);
      if (losses != 0) fail("length update: loss");
      if (int'(out_m_sel) != to_m) fail("length update: o_m_sel not changed");
    end
    $display("length update: passed");
  endtask

  task automatic test_soak(int episodes);
    for (int episode = 0; episode < episodes; episode++) begin
      int m_sel = $urandom_range(4, 0);
      int span = 6000 + $urandom_range(6000, 0);
      int start;
      int tolerance = $urandom_range(15, 0);
      int gaps = 25 * $urandom_range(2, 0);
      tol = 4'(tolerance);
      restart(m_sel, $urandom_range(3, 0), $urandom_range(3 * WORD_BITS, 0), gaps);
      check_starts = 1'b0;
      gen_random_errors = 1'b1;
      gen_err_tol = tolerance;
      start = cycle;
      while (cycle - start < span) begin
        int roll = $urandom_range(999, 0);
        if (roll < 8) begin
          gen_insert = $urandom_range(1500, 1);
        end else if (roll < 16) begin
          gen_drop = $urandom_range(1500, 1);
        end else if (roll < 20) begin
          line_in_srst = 1'b1;
          srst_left = $urandom_range(4, 1);
        end else if (roll < 40 && out_sync && gen_change_frame < gen_frame) begin
          gen_change_frame = gen_frame + 2;
          gen_change_m = $urandom_range(4, 0);
          pulse_cycle = cycle + frame_cycles(gen_m, 1) + $urandom_range(30, 0);
          pulse_m = gen_change_m;
        end else if (roll < 60) begin
          for (int frame = gen_frame + 1; frame < gen_frame + 7; frame++) begin
            gen_err[frame] = error_mask(tolerance + 1);
          end
        end
        run($urandom_range(100, 1));
      end
    end
    gap_pct = 0;
    tol = 4'(6);
    $display("soak: %0d episodes, %0d gains, %0d losses", episodes, gains, losses);
  endtask

  function automatic void report_locks();
    lock_kind_e kind = kind.first();
    $display("lock times in cycles (line word in to o_sync_gained, or o_loss to o_sync_gained)");
    forever begin
      for (int m_sel = 0; m_sel < NUM_M; m_sel++) begin
        int low = 1 << 30;
        int high = 0;
        int count = 0;
        foreach (lock_m[idx]) begin
          if (lock_m[idx] == m_sel && lock_kind[idx] == kind) begin
            low  = (lock_cycles[idx] < low) ? lock_cycles[idx] : low;
            high = (lock_cycles[idx] > high) ? lock_cycles[idx] : high;
            count++;
          end
        end
        if (count > 0) begin
          $display("  %-15s m=%0d T=%0.1f: %0d locks, %0d to %0d", kind.name(), 256 + 64 * m_sel,
                   real'(frame_len(m_sel)) / WORD_BITS, count, low, high);
        end
      end
      if (kind == kind.last()) break;
      kind = kind.next();
    end
  endfunction

  // MAIN
  initial begin
    static int seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    void'($urandom(seed));

    rst_n = 1'b0;
    srst = 1'b0;
    line_data = '0;
    line_valid = 1'b0;
    tol = 4'(6);
    len_update = 1'b0;
    len_m_sel = M_256;
    cycle = 0;
    gap_pct = 0;
    idle_left = 0;
    idle_after_straddle = 1'b0;
    srst_left = 0;
    line_in_srst = 1'b0;
    pulse_cycle = -1;
    pulse_m = 0;
    gains = 0;
    losses = 0;
    starts_seen = 0;
    len_arm_frame = -1;
    check_starts = 1'b0;
    check_clean = 1'b0;
    model_tol = 6;
    model_reset();
    gen_start(0, 0, 0);
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    test_lock_sweep();
    test_straddle_270();
    test_hunt_rules();
    test_loss_count();
    test_tolerance();
    test_slip();
    test_gaps();
    test_soft_reset();
    test_len_update();
    test_soak(12);

    report_locks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
