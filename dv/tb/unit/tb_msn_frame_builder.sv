// Unit testbench of the transmit frame builder against frame and cycle models.
module tb_msn_frame_builder;
  import msn_pkg::*;

  localparam int FIFO_DEPTH = 512;
  localparam int LINE_W = HD_LINE_W;
  localparam int GEARBOX_CAP = 2 * LINE_W + BEAT_W;
  localparam int FRAME_TIMEOUT = 6000;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int MAX_INFO = M_MAX * M_MAX;
  localparam int SD_INFO_ROWS = SD_K;
  localparam tx_cfg_t CFG_RESET = '{oh_user: '0, prbs_en: 1'b0, mode: MODE_RESET};

  // READY PATTERNS
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_LINE
  } ready_mode_e;

  typedef struct {
    tx_cfg_t     cfg;
    int          level;
    logic        defect;
    logic        uncorr;
    hdr_fields_t fields;
    logic        is_drain;
    logic        prbs;
    int          cycle;
  } frame_start_t;

  logic clk;
  logic rst_n;
  logic srst;
  logic [FIFO_LEVEL_W-1:0] level;
  logic [1:0] head_valid;
  logic [1:0][CLIENT_W-1:0] head_data;
  logic [1:0] pop;
  tx_cfg_t cfg_active;
  logic cfg_pending;
  logic cfg_apply;
  logic remote_defect;
  logic remote_uncorr;
  logic beat_valid;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_data;
  tx_beat_t beat;
  logic frame_start;
  logic drain;
  mode_t line_mode;

  msn_frame_builder dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_srst                (srst),
      .i_level               (level),
      .i_head_valid          (head_valid),
      .i_head_data           (head_data),
      .o_pop                 (pop),
      .i_cfg_active          (cfg_active),
      .i_cfg_pending         (cfg_pending),
      .o_cfg_apply           (cfg_apply),
      .i_remote_defect       (remote_defect),
      .i_remote_uncorrectable(remote_uncorr),
      .o_beat_valid          (beat_valid),
      .i_beat_ready          (beat_ready),
      .o_beat_data           (beat_data),
      .o_beat                (beat),
      .o_frame_start         (frame_start),
      .o_drain               (drain),
      .o_line_mode           (line_mode)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TEST KNOBS
  int cycle;
  int seed;
  ready_mode_e ready_mode;
  int ready_percent;
  int client_percent;
  int lag_percent;
  int remote_percent;
  logic hold_reset;
  logic hold_srst;
  logic req_commit;
  tx_cfg_t req_cfg;
  logic line_check;
  logic rate_check;
  int rate_frames;
  int last_start_cycle;
  int last_start_cycles_needed;
  logic expect_full;

  // MODELS
  logic [CLIENT_W-1:0] fifo_q[$];
  logic [CLIENT_W-1:0] popped_q[$];
  frame_start_t starts_q[$];
  tx_cfg_t active_m;
  tx_cfg_t shadow_m;
  logic pending_m;
  int pending_since;
  logic [PRBS_LEN-1:0] prbs_state;
  logic [7:0] prev_bip;
  logic have_prev_frame;
  hdr_fields_t prev_fields;

  // frame sequence model
  logic model_started;
  logic [MFI_W-1:0] model_mfi;
  mode_t model_line_mode;
  mode_t model_target;
  int model_drain_left;
  logic model_prev_drain;
  logic status_check;

  // captured frame
  logic in_frame;
  logic [HDR_W-1:0] cap_header;
  tx_beat_t cap_header_side;
  logic [BEAT_W-1:0] cap_data[$];
  tx_beat_t cap_side[$];
  logic prev_valid;
  logic prev_ready;
  logic [BEAT_W-1:0] prev_data;
  tx_beat_t prev_beat;

  // line model
  int bucket;
  logic line_started;
  int underruns;

  // results
  int frames_checked;
  int drain_frames;
  int prbs_frames;
  int chain_frames;
  int full_frames;
  int last_check_cycle;
  int applies;
  int held_commits;
  int words_checked;
  logic [15:0] modes_seen;
  bit info_bits[MAX_INFO];

  // MODE HELPERS
  function automatic int row_bits(mode_t mode);
    return mode_m(mode.m_sel);
  endfunction

  function automatic int info_rows(mode_t mode);
    return (mode.code == CODE_SD) ? SD_INFO_ROWS : mode_m(mode.m_sel);
  endfunction

  function automatic int slot_cap(mode_t mode);
    int slots = mode_slots(mode);
    int count_max = mode_count_max(mode);
    return (slots < count_max) ? slots : count_max;
  endfunction

  function automatic int mode_number(mode_t mode);
    return (mode.code == CODE_SD) ? 15 : 5 * int'(mode.t_sel) + int'(mode.m_sel);
  endfunction

  function automatic logic [CLIENT_W-1:0] random_word();
    logic [CLIENT_W-1:0] word;
    for (int i = 0; i < CLIENT_W / 32; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  // PRBS31, bit-serial from the recurrence
  function automatic logic [CLIENT_W-1:0] prbs_next_word();
    logic [CLIENT_W-1:0] word;
    for (int b = 0; b < CLIENT_W; b++) begin
      word[b] = prbs_state[0];
      prbs_state = {prbs_state[0] ^ prbs_state[PRBS_LEN-PRBS_TAP], prbs_state[PRBS_LEN-1:1]};
    end
    return word;
  endfunction

  // HEADER CODE CHECKS
  function automatic logic [HDR_BCH_PAR_W-1:0] header_remainder(logic [HDR_W-1:0] header);
    logic [HDR_BCH_PAR_W:0] rem;
    rem = '0;
    for (int s = 0; s < HDR_FIELD_W + HDR_BCH_PAR_W; s++) begin
      rem = {rem[HDR_BCH_PAR_W-1:0], header[ALIGN_W+s]};
      if (rem[HDR_BCH_PAR_W]) rem = rem ^ HDR_GEN_POLY;
    end
    return rem[HDR_BCH_PAR_W-1:0];
  endfunction

  function automatic logic [HDR_GF_M-1:0] gf64_mul(logic [HDR_GF_M-1:0] a, logic [HDR_GF_M-1:0] b);
    logic [HDR_GF_M-1:0] product;
    logic [  HDR_GF_M:0] shifted;
    product = '0;
    shifted = {1'b0, a};
    for (int i = 0; i < HDR_GF_M; i++) begin
      if (b[i]) product = product ^ shifted[HDR_GF_M-1:0];
      shifted = shifted << 1;
      if (shifted[HDR_GF_M]) shifted = shifted ^ HDR_GF_POLY;
    end
    return product;
  endfunction

  // c(alpha^i) for i = 1 to 6 by Horner, highest degree first
  function automatic logic header_syndromes_zero(logic [HDR_W-1:0] header);
    logic [HDR_GF_M-1:0] beta;
    logic [HDR_GF_M-1:0] acc;
    beta = HDR_GF_M'(1);
    for (int i = 1; i <= 6; i++) begin
      beta = gf64_mul(beta, HDR_GF_M'(2));
      acc  = '0;
      for (int s = 0; s < HDR_FIELD_W + HDR_BCH_PAR_W; s++) begin
        acc = gf64_mul(acc, beta) ^ HDR_GF_M'(header[ALIGN_W+s]);
      end
      if (acc != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic fail(string msg);
    $fatal(1, "cycle %0d: %s", cycle, msg);
  endtask

  // FRAME SEQUENCE MODEL, advanced at every frame start
  task automatic model_frame_start(inout frame_start_t fs);
    hdr_fields_t f;
    mode_t active_mode;
    active_mode = fs.cfg.mode;
    f = '0;
    f.mfi = model_mfi;
    fs.is_drain = 1'b0;
    if (!model_started) begin
      model_started = 1'b1;
      model_line_mode = active_mode;
      f.mode = active_mode;
      f.chain_start = 1'b1;
      f.next_mode = active_mode;
    end else if (model_drain_left > 0) begin
      f.mode = model_line_mode;
      f.drain = DRAIN_W'(model_drain_left);
      f.next_mode = model_target;
      fs.is_drain = 1'b1;
      model_drain_left--;
    end else if (model_prev_drain) begin
      model_line_mode = model_target;
      f.mode = model_target;
      f.chain_start = 1'b1;
      f.next_mode = model_target;
    end else if (active_mode != model_line_mode) begin
      model_target = active_mode;
      f.mode = model_line_mode;
      f.drain = DRAIN_W'(DRAIN_FRAMES);
      f.next_mode = active_mode;
      fs.is_drain = 1'b1;
      model_drain_left = DRAIN_FRAMES - 1;
    end else begin
      f.mode = model_line_mode;
      f.next_mode = model_line_mode;
    end
    model_prev_drain = fs.is_drain;
    model_mfi = model_mfi + 1'b1;
    fs.fields = f;
    fs.prbs = fs.cfg.prbs_en && !fs.is_drain;
  endtask

  task automatic models_reset();
    fifo_q.delete();
    popped_q.delete();
    starts_q.delete();
    prbs_state = '1;
    prev_bip = '0;
    have_prev_frame = 1'b0;
    model_started = 1'b0;
    model_mfi = '0;
    model_line_mode = MODE_RESET;
    model_target = MODE_RESET;
    model_drain_left = 0;
    model_prev_drain = 1'b0;
    status_check = 1'b0;
    in_frame = 1'b0;
    cap_data.delete();
    cap_side.delete();
    prev_valid = 1'b0;
    bucket = 0;
    line_started = 1'b0;
  endtask

  // FRAME CHECK
  task automatic check_frame();
    frame_start_t fs;
    hdr_fields_t f;
    mode_t mode;
    int m;
    int rows_per_beat;
    int row_info;
    int rows_with_info;
    int beats;
    int info_total;
    int slots;
    int count;
    int expected_count;
    logic [SCR_LEN-1:0] scr;
    logic [OH_W-1:0] oh;
    logic [CLIENT_W-1:0] slot_word;
    logic [CLIENT_W-1:0] expected_word;
    logic [7:0] bip;
    logic parity;

    if (starts_q.size() == 0) fail("frame on the output without a frame start");
    fs = starts_q.pop_front();

    // header word
    for (int h = 0; h < ALIGN_W; h++) begin
      if (cap_header[h] !== ALIGN_WORD[h]) fail("alignment word wrong");
    end
    if (header_remainder(cap_header) != '0) fail("header is not a codeword of g(x)");
    if (!header_syndromes_zero(cap_header)) fail("header syndromes in GF(2^6) not zero");
    parity = 1'b0;
    for (int h = ALIGN_W; h < HDR_W; h++) parity ^= cap_header[h];
    if (parity) fail("header overall parity odd");
    f = cap_header[ALIGN_W+:HDR_FIELD_W];
    if (f !== fs.fields) begin
      $display("got mfi %0d mode %h chain %0b drain %0d next %h res %h", f.mfi, f.mode,
               f.chain_start, f.drain, f.next_mode, f.reserved);
      $display("exp mfi %0d mode %h chain %0b drain %0d next %h", fs.fields.mfi, fs.fields.mode,
               fs.fields.chain_start, fs.fields.drain, fs.fields.next_mode);
      fail("header fields differ from the frame sequence");
    end

    // field sequence against the previous frame on the line
    if (f.drain > DRAIN_W'(DRAIN_FRAMES)) fail("drain value above 8");
    if (f.drain == '0 && f.next_mode != f.mode) fail("next_mode differs outside a drain");
    if (!have_prev_frame) begin
      if (f.mfi != '0 || !f.chain_start)
        fail("first frame after reset lacks index 0 or chain start");
    end else begin
      if (f.mfi != prev_fields.mfi + 1'b1) fail("multiframe index did not step by one");
      if (prev_fields.drain > DRAIN_W'(1)) begin
        if (f.drain != prev_fields.drain - 1'b1 || f.mode != prev_fields.mode
            || f.next_mode != prev_fields.next_mode || f.chain_start) begin
          fail("drain countdown broken");
        end
      end else if (prev_fields.drain == DRAIN_W'(1)) begin
        if (f.drain != '0 || !f.chain_start || f.mode != prev_fields.next_mode) begin
          fail("frame after the drain is not a chain start in the new mode");
        end
      end else begin
        if (f.chain_start || f.mode != prev_fields.mode)
          fail("mode or chain changed without a drain");
        if (f.drain != '0 && f.drain != DRAIN_W'(DRAIN_FRAMES)) fail("drain did not start at 8");
      end
    end
    have_prev_frame = 1'b1;
    prev_fields = f;

    mode = f.mode;
    m = row_bits(mode);
    rows_per_beat = mode_rows_per_beat(mode.m_sel);
    row_info = mode_info_per_row(mode);
    rows_with_info = info_rows(mode);
    beats = m / rows_per_beat;
    info_total = rows_with_info * row_info;
    slots = mode_slots(mode);

    // beat sidebands
    if (cap_header_side.mode != mode || cap_header_side.chain_start != f.chain_start
        || cap_header_side.last || cap_header_side.row != '0) begin
      fail("header beat sideband wrong");
    end
    if (cap_data.size() != beats)
      fail($sformatf("%0d block beats, expected %0d", cap_data.size(), beats));
    for (int b = 0; b < beats; b++) begin
      if (cap_side[b].header || cap_side[b].mode != mode
          || cap_side[b].chain_start != f.chain_start
          || cap_side[b].row != ROW_W'(b * rows_per_beat)
          || cap_side[b].last != (b == beats - 1)) begin
        fail($sformatf("block beat %0d sideband wrong", b));
      end
    end

    // rows into information bits
    for (int b = 0; b < beats; b++) begin
      for (int bit_pos = rows_per_beat * m; bit_pos < BEAT_W; bit_pos++) begin
        if (cap_data[b][bit_pos] !== 1'b0) fail("bits above the beat rows not zero");
      end
      for (int k = 0; k < rows_per_beat; k++) begin
        int r = b * rows_per_beat + k;
        for (int c = 0; c < m; c++) begin
          logic bit_value = cap_data[b][k*m+c];
          if (r < rows_with_info && c < row_info) info_bits[r*row_info+c] = bit_value;
          else if (bit_value !== 1'b0) fail($sformatf("parity position (%0d, %0d) not zero", r, c));
        end
      end
    end

    // descramble
    scr = '1;
    for (int n = 0; n < info_total; n++) begin
      info_bits[n] ^= scr[0];
      scr = {scr[0] ^ scr[SCR_LEN-SCR_TAP], scr[SCR_LEN-1:1]};
    end

    // overhead
    for (int i = 0; i < OH_W; i++) oh[i] = info_bits[i];
    count = int'(oh[7:0]);
    if (oh[15:8] != oh[7:0] || oh[23:16] != oh[7:0]) fail("payload count copies differ");
    if (fs.is_drain) expected_count = 0;
    else if (fs.prbs) expected_count = slot_cap(mode);
    else expected_count = (fs.level < slot_cap(mode)) ? fs.level : slot_cap(mode);
    if (count != expected_count)
      fail($sformatf("payload count %0d, expected %0d (level %0d)", count, expected_count, fs.level
           ));
    if (count > slots || count > mode_count_max(mode)) fail("payload count above its limit");
    if (oh[24] !== fs.defect || oh[25] !== fs.uncorr) fail("remote alarm bits wrong");
    if (oh[31:26] != '0) fail("alarm reserved bits not zero");
    if (oh[39:32] !== prev_bip) fail($sformatf("bip8 %h, expected %h", oh[39:32], prev_bip));
    if (oh[47:40] !== {1'b0, fs.cfg.prbs_en, mode}) fail("config echo wrong");
    if (oh[79:48] !== fs.cfg.oh_user) fail("user overhead wrong");
    if (oh[OH_W-1:80] != '0) fail("overhead reserved bits not zero");

    // payload slots
    bip = '0;
    for (int j = 0; j < slots; j++) begin
      for (int b = 0; b < CLIENT_W; b++) slot_word[b] = info_bits[OH_W+j*CLIENT_W+b];
      if (((j + 1) * count) / slots > (j * count) / slots) begin
        if (fs.prbs) begin
          expected_word = prbs_next_word();
        end else begin
          if (popped_q.size() == 0) fail("data slot without a popped client word");
          expected_word = popped_q.pop_front();
        end
        words_checked++;
      end else begin
        expected_word = '0;
      end
      if (slot_word !== expected_word) begin
        for (int b = 0; b < CLIENT_W; b++) begin
          if (slot_word[b] !== expected_word[b]) begin
            fail($sformatf(
                 "payload slot %0d of %0d (C = %0d) wrong from bit %0d", j, slots, count, b));
          end
        end
      end
      for (int b = 0; b < CLIENT_W; b++) bip[b%8] ^= slot_word[b];
    end
    for (int n = OH_W + slots * CLIENT_W; n < info_total; n++) begin
      if (info_bits[n] !== 1'b0) fail("stuff bit not zero");
    end
    prev_bip = bip;

    // tallies
    frames_checked++;
    last_check_cycle = cycle;
    modes_seen[mode_number(mode)] = 1'b1;
    if (fs.is_drain) drain_frames++;
    if (fs.prbs) prbs_frames++;
    if (f.chain_start) chain_frames++;
    if (expect_full && !fs.is_drain) begin
      if (count != slot_cap(mode)) fail("frame below C_max with a full FIFO");
      full_frames++;
    end
  endtask

  // CYCLE MODEL
  task automatic cycle_step();
    int hv;
    logic [1:0] hv_bits;
    frame_start_t fs;

    cycle++;
    if (cycle > MAX_CYCLES) fail("cycle limit reached");
    if (cycle - last_check_cycle > FRAME_TIMEOUT) fail("no frame completed in time");

    // reset of the datapath
    if (!rst_n || srst) begin
      models_reset();
      if (!rst_n) begin
        active_m   = CFG_RESET;
        shadow_m   = CFG_RESET;
        pending_m  = 1'b0;
        req_commit = 1'b0;
      end else if (pending_m) begin
        active_m  = shadow_m;
        pending_m = 1'b0;
      end
      last_check_cycle = cycle;
      rst_n <= !hold_reset;
      srst <= hold_srst;
      level <= '0;
      head_valid <= '0;
      cfg_active <= active_m;
      cfg_pending <= pending_m;
      beat_ready <= 1'b0;
      return;
    end

    // status after a frame start
    if (status_check) begin
      if (line_mode != model_line_mode) fail("line mode status wrong");
      if (drain != model_prev_drain) fail("drain status wrong");
      status_check = 1'b0;
    end

    // register block
    if (cfg_apply) begin
      if (!cfg_pending) fail("apply without a pending set");
      if (model_prev_drain) fail("set applied while a drain runs");
      active_m  = shadow_m;
      pending_m = 1'b0;
      applies++;
    end
    if (req_commit) begin
      shadow_m = req_cfg;
      if (!pending_m) pending_since = cycle + 1;
      pending_m  = 1'b1;
      req_commit = 1'b0;
    end

    // frame start
    if (frame_start) begin
      if (cfg_pending && pending_since <= cycle - 1) begin
        if (!model_prev_drain) fail("pending set not applied at the frame boundary");
        held_commits++;
      end
      fs.cfg = cfg_active;
      fs.level = int'(level);
      fs.defect = remote_defect;
      fs.uncorr = remote_uncorr;
      fs.cycle = cycle;
      model_frame_start(fs);
      starts_q.push_back(fs);
      if (rate_check && last_start_cycle > 0) begin
        if (cycle - last_start_cycle != last_start_cycles_needed) begin
          fail($sformatf(
               "frame took %0d cycles to build, expected %0d",
               cycle - last_start_cycle,
               last_start_cycles_needed
               ));
        end
        rate_frames++;
      end
      last_start_cycle = cycle;
      last_start_cycles_needed = 2 +
          mode_m(fs.fields.mode.m_sel) / mode_rows_per_beat(fs.fields.mode.m_sel);
      status_check = 1'b1;
    end

    // ingress FIFO
    hv = 0;
    if (head_valid[0]) hv = head_valid[1] ? 2 : 1;
    if (int'(pop) > hv) fail("pop beyond the valid head words");
    for (int i = 0; i < int'(pop); i++) popped_q.push_back(fifo_q.pop_front());
    if (fifo_q.size() < FIFO_DEPTH && $urandom_range(99) < client_percent) begin
      fifo_q.push_back(random_word());
    end
    hv = (fifo_q.size() < 2) ? fifo_q.size() : 2;
    if (hv > 0 && $urandom_range(99) < lag_percent) hv = $urandom_range(hv - 1);
    hv_bits = (hv == 2) ? 2'b11 : (hv == 1) ? 2'b01 : 2'b00;
    level <= FIFO_LEVEL_W'(fifo_q.size());
    head_valid <= hv_bits;
    head_data[0] <= (fifo_q.size() > 0) ? fifo_q[0] : random_word();
    head_data[1] <= (fifo_q.size() > 1) ? fifo_q[1] : random_word();

    // beat capture
    if (prev_valid && !prev_ready) begin
      if (!beat_valid || beat_data !== prev_data || beat !== prev_beat) begin
        fail("beat changed while stalled");
      end
    end
    prev_valid = beat_valid;
    prev_ready = beat_ready;
    prev_data  = beat_data;
    prev_beat  = beat;
    if (beat_valid && beat_ready) begin
      if (beat.header) begin
        if (in_frame) fail("header beat inside a block");
        in_frame = 1'b1;
        cap_header = beat_data[HDR_W-1:0];
        cap_header_side = beat;
        for (int i = HDR_W; i < BEAT_W; i++) begin
          if (beat_data[i] !== 1'b0) fail("header beat bits above 127 not zero");
        end
        cap_data.delete();
        cap_side.delete();
      end else begin
        if (!in_frame) fail("block beat without a header");
        cap_data.push_back(beat_data);
        cap_side.push_back(beat);
        if (beat.last) begin
          check_frame();
          in_frame = 1'b0;
        end
      end
      bucket += beat.header ? HDR_W : mode_rows_per_beat(beat.mode.m_sel) * row_bits(beat.mode);
    end

    // line drain
    if (!line_started && bucket >= GEARBOX_CAP - BEAT_W) line_started = 1'b1;
    if (line_started) begin
      if (bucket >= LINE_W) bucket -= LINE_W;
      else if (line_check) begin
        underruns++;
        $display("cycle %0d: line underrun in mode %h", cycle, model_line_mode);
      end
    end

    // next inputs
    unique case (ready_mode)
      READY_ALWAYS: beat_ready <= 1'b1;
      READY_RANDOM: beat_ready <= $urandom_range(99) < ready_percent;
      default: beat_ready <= bucket + BEAT_W <= GEARBOX_CAP;
    endcase
    if ($urandom_range(999) < remote_percent) remote_defect <= ~remote_defect;
    if ($urandom_range(999) < remote_percent) remote_uncorr <= ~remote_uncorr;
    cfg_active <= active_m;
    cfg_pending <= pending_m;
    rst_n <= !hold_reset;
    srst <= hold_srst;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle_step();
    end
  end

  // SEQUENCE HELPERS
  task automatic commit(mode_t mode, logic prbs_en);
    @(negedge clk);
    req_cfg = '{oh_user: $urandom, prbs_en: prbs_en, mode: mode};
    req_commit = 1'b1;
    @(negedge clk);
  endtask

  task automatic wait_frames(int count);
    int target = frames_checked + count;
    while (frames_checked < target) @(negedge clk);
  endtask

  task automatic wait_line_mode(mode_t mode);
    int start = cycle;
    while (model_line_mode != mode || model_prev_drain || model_drain_left != 0) begin
      @(negedge clk);
      if (cycle - start > 60 * FRAME_TIMEOUT) fail("mode change did not finish");
    end
  endtask

  task automatic change_mode(mode_t mode, logic prbs_en, int frames_after);
    commit(mode, prbs_en);
    wait_line_mode(mode);
    wait_frames(frames_after);
  endtask

  // A commit can be placed on the release edge, so it is seen in the first cycle after the reset.
  task automatic soft_reset(int cycles, logic commit_on_release, mode_t mode);
    @(negedge clk);
    hold_srst = 1'b1;
    repeat (cycles) @(negedge clk);
    hold_srst = 1'b0;
    if (commit_on_release) begin
      req_cfg = '{oh_user: $urandom, prbs_en: 1'b0, mode: mode};
      req_commit = 1'b1;
    end
  endtask

  task automatic full_reset(int cycles);
    @(negedge clk);
    hold_reset = 1'b1;
    repeat (cycles) @(negedge clk);
    hold_reset = 1'b0;
  endtask

  function automatic mode_t hd(m_sel_e m_sel, t_sel_e t_sel);
    return '{t_sel: t_sel, m_sel: m_sel, code: CODE_HD};
  endfunction

  // TEST SEQUENCE
  initial begin
    mode_t next_mode;
    mode_t other_mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle = 0;
    ready_mode = READY_RANDOM;
    ready_percent = 70;
    client_percent = 90;
    lag_percent = 0;
    remote_percent = 5;
    hold_reset = 1'b1;
    hold_srst = 1'b0;
    req_commit = 1'b0;
    line_check = 1'b0;
    rate_check = 1'b0;
    rate_frames = 0;
    last_start_cycle = 0;
    last_start_cycles_needed = 0;
    expect_full = 1'b0;
    active_m = CFG_RESET;
    shadow_m = active_m;
    pending_m = 1'b0;
    pending_since = 0;
    frames_checked = 0;
    drain_frames = 0;
    prbs_frames = 0;
    chain_frames = 0;
    full_frames = 0;
    last_check_cycle = 0;
    applies = 0;
    held_commits = 0;
    words_checked = 0;
    underruns = 0;
    modes_seen = '0;
    models_reset();
    rst_n = 1'b0;
    srst = 1'b0;
    level = '0;
    head_valid = '0;
    head_data = '0;
    cfg_active = active_m;
    cfg_pending = 1'b0;
    remote_defect = 1'b0;
    remote_uncorr = 1'b0;
    beat_ready = 1'b0;

    repeat (5) @(negedge clk);
    hold_reset = 1'b0;

    // default mode under random ready
    wait_frames(6);

    // every HD mode, each reached through a drain
    for (int t = 0; t <= int'(T_4); t++) begin
      for (int m = 0; m <= int'(M_512); m++) begin
        next_mode = hd(m_sel_e'((m + 2 * t) % 5), t_sel_e'(t));
        if (next_mode != model_line_mode) change_mode(next_mode, 1'b0, 3);
      end
    end

    // commit during a drain stays pending until the first frame of the new mode
    next_mode  = hd(M_320, T_3);
    other_mode = hd(M_448, T_2);
    commit(next_mode, 1'b0);
    while (!model_prev_drain) @(negedge clk);
    wait_frames(2);
    commit(other_mode, 1'b0);
    wait_line_mode(next_mode);
    wait_line_mode(other_mode);
    wait_frames(2);

    // a commit that keeps the mode changes the user field without a drain
    commit(other_mode, 1'b0);
    wait_frames(4);

    // PRBS payload, across a mode change and back to client data
    change_mode(other_mode, 1'b1, 5);
    change_mode(hd(M_256, T_4), 1'b1, 5);
    change_mode(hd(M_256, T_4), 1'b0, 3);

    // slow client, late head words and a busy line
    client_percent = 35;
    lag_percent = 30;
    ready_percent = 50;
    wait_frames(12);
    change_mode(hd(M_384, T_3), 1'b0, 12);
    client_percent = 90;
    lag_percent = 10;
    ready_percent = 70;

    // soft reset in mid-traffic, with a commit pending or on the release
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 4; i++) begin
      repeat ($urandom_range(40, 400)) @(negedge clk);
      if (i == 1) commit(hd(M_448, T_4), 1'b0);
      soft_reset($urandom_range(1, 4), i >= 2, hd(m_sel_e'(i), T_3));
      wait_frames(4);
    end

    // full reset in mid-traffic
    repeat ($urandom_range(40, 400)) @(negedge clk);
    full_reset($urandom_range(1, 4));
    wait_frames(4);
    ready_mode = READY_RANDOM;

    // resets of exactly one cycle in mid-traffic, with a set pending across them
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 4; i++) begin
      repeat ($urandom_range(40, 400)) @(negedge clk);
      commit(hd(m_sel_e'(i + 1), T_2), 1'b0);
      if (i % 2 == 0) full_reset(1);
      else soft_reset(1, i == 3, hd(M_256, T_3));
      wait_frames(4);
    end
    ready_mode = READY_RANDOM;

    // builder rate with a free output and a full FIFO, one beat per cycle
    client_percent = 100;
    lag_percent = 0;
    ready_mode = READY_ALWAYS;
    repeat (700) @(negedge clk);
    for (int m = 0; m <= int'(M_512); m++) begin
      change_mode(hd(m_sel_e'(m), T_4), 1'b0, 1);
      rate_check = 1'b1;
      wait_frames(3);
      rate_check = 1'b0;
    end
    if (rate_frames == 0) fail("builder rate not measured");

    // full line rate with a full FIFO in every m
    ready_mode = READY_LINE;
    repeat (600) @(negedge clk);
    for (int t = 0; t <= int'(T_4); t++) begin
      for (int m = 0; m <= int'(M_512); m++) begin
        change_mode(hd(m_sel_e'(m), t_sel_e'(t)), 1'b0, 1);
        expect_full = 1'b1;
        line_check  = 1'b1;
        wait_frames(6);
        line_check  = 1'b0;
        expect_full = 1'b0;
      end
    end
    if (underruns != 0) fail($sformatf("%0d line underruns at full rate", underruns));

    // SD framing
    ready_mode = READY_RANDOM;
    client_percent = 80;
    change_mode('{t_sel: T_2, m_sel: M_256, code: CODE_SD}, 1'b0, 6);
    change_mode(hd(M_512, T_2), 1'b0, 2);

    if (modes_seen != 16'hFFFF) fail($sformatf("modes seen %h", modes_seen));
    if (drain_frames == 0 || prbs_frames == 0 || full_frames == 0 || held_commits == 0) begin
      fail("a frame kind or the held commit was not seen");
    end
    $display("frames %0d, drain %0d, PRBS %0d, chain starts %0d, full %0d, words %0d",
             frames_checked, drain_frames, prbs_frames, chain_frames, full_frames, words_checked);
    $display("applies %0d, commits held by a drain %0d", applies, held_commits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
