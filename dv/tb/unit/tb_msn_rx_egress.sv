// Unit testbench of the receive egress with a behavioural block source.
module tb_msn_rx_egress;
  import msn_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int T_NUM = T_MAX - T_MIN + 1;
  localparam int FIFO_DEPTH = 256;
  localparam int LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int BIP_W = 8;

  // DUT
  // The HD and SD builds of the egress share the block source, and sd_active picks the one that
  // takes the beats and is checked.
  logic                    clk;
  logic                    rst_n;
  logic                    srst;
  logic                    sd_active;
  logic                    beat_valid;
  logic     [  BEAT_W-1:0] beat_data;
  rx_beat_t                beat;
  logic                    beat_hdr_err;
  logic     [CLIENT_W-1:0] rx_tdata;
  logic                    rx_tvalid;
  logic                    rx_tuser;
  logic     [CLIENT_W-1:0] payload_word;
  logic                    payload_valid;
  logic                    word_out;
  logic                    block_out;
  logic     [         3:0] bip_err_add;
  logic     [        31:0] oh_user;
  logic     [        15:0] oh_status;
  logic     [ LEVEL_W-1:0] fifo_level;

  typedef struct packed {
    logic [CLIENT_W-1:0] rx_tdata;
    logic                rx_tvalid;
    logic                rx_tuser;
    logic [CLIENT_W-1:0] payload_word;
    logic                payload_valid;
    logic                word_out;
    logic                block_out;
    logic [3:0]          bip_err_add;
    logic [31:0]         oh_user;
    logic [15:0]         oh_status;
    logic [LEVEL_W-1:0]  fifo_level;
  } dut_out_t;

  dut_out_t hd_out;
  dut_out_t sd_out;

  msn_rx_egress #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst         (srst),
      .i_beat_valid   (beat_valid && !sd_active),
      .i_beat_data    (beat_data),
      .i_beat         (beat),
      .i_beat_hdr_err (beat_hdr_err),
      .o_rx_tdata     (hd_out.rx_tdata),
      .o_rx_tvalid    (hd_out.rx_tvalid),
      .o_rx_tuser     (hd_out.rx_tuser),
      .o_payload_word (hd_out.payload_word),
      .o_payload_valid(hd_out.payload_valid),
      .o_word_out     (hd_out.word_out),
      .o_block_out    (hd_out.block_out),
      .o_bip_err_add  (hd_out.bip_err_add),
      .o_oh_user      (hd_out.oh_user),
      .o_oh_status    (hd_out.oh_status),
      .o_fifo_level   (hd_out.fifo_level)
  );

  msn_rx_egress #(
      .BUILD_SD  (1'b1),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut_sd (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst         (srst),
      .i_beat_valid   (beat_valid && sd_active),
      .i_beat_data    (beat_data),
      .i_beat         (beat),
      .i_beat_hdr_err (beat_hdr_err),
      .o_rx_tdata     (sd_out.rx_tdata),
      .o_rx_tvalid    (sd_out.rx_tvalid),
      .o_rx_tuser     (sd_out.rx_tuser),
      .o_payload_word (sd_out.payload_word),
      .o_payload_valid(sd_out.payload_valid),
      .o_word_out     (sd_out.word_out),
      .o_block_out    (sd_out.block_out),
      .o_bip_err_add  (sd_out.bip_err_add),
      .o_oh_user      (sd_out.oh_user),
      .o_oh_status    (sd_out.oh_status),
      .o_fifo_level   (sd_out.fifo_level)
  );

  assign {rx_tdata, rx_tvalid, rx_tuser, payload_word, payload_valid, word_out, block_out,
          bip_err_add, oh_user, oh_status, fifo_level} = sd_active ? sd_out : hd_out;

  // The idle build must stay silent.
  always @(posedge clk) begin
    if (rst_n && (sd_active ? hd_out.rx_tvalid || hd_out.block_out
                            : sd_out.rx_tvalid || sd_out.block_out)) begin
      $fatal(1, "output from the idle build");
    end
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // BLOCK SOURCE
  typedef struct {
    logic [CLIENT_W-1:0] data;
    logic                tuser;
  } word_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    rx_beat_t          beat;
    bit                hdr_err;
  } beat_t;

  typedef struct {
    mode_t       mode;
    int          count;                 // payload count sent
    int          count_field;           // value written into the count copies
    int          copy_error;            // which count copy is corrupted, -1 for none
    bit          uncorrectable;
    bit          linked;
    bit          hdr_err;
    int          slot_errors;           // bit flips in the payload slots
    int          stuff_errors;          // bit flips after the last slot
    bit          bip_field_error;
    logic [31:0] user;
    bit          remote_defect;
    bit          remote_uncorrectable;
  } block_cfg_t;

  typedef struct {
    logic [31:0] user;
    logic [15:0] status;
  } oh_expect_t;

  beat_t                  beat_q                                                   [$];
  word_t                  word_expect_q                                            [$];
  oh_expect_t             oh_expect_q                                              [$];
  int                     word_index;
  logic       [BIP_W-1:0] sent_bip;  // transmitter BIP-8 of the previous block
  logic       [BIP_W-1:0] received_bip;  // BIP-8 of the previous block as received
  bit                     previous_valid;
  bit                     previous_hdr_err;
  int                     expect_bip_errors;
  int                     seen_bip_errors;
  int                     seen_words;
  int                     seen_blocks;
  int                     sent_blocks;
  int                     max_level;
  int                     mfi;

  // SD rows 239 to 255 are column parity, so an SD block has 239 information rows.
  function automatic int info_per_row(mode_t mode);
    if (mode.code == CODE_SD) return SD_K;
    return int'(mode_m(mode.m_sel)) - (10 * (int'(mode.t_sel) + T_MIN) + 1);
  endfunction

  function automatic int info_rows(mode_t mode);
    return (mode.code == CODE_SD) ? SD_K : int'(mode_m(mode.m_sel));
  endfunction

  function automatic int slots_of(mode_t mode);
    return (info_rows(mode) * info_per_row(mode) - OH_W) / CLIENT_W;
  endfunction

  function automatic int count_max_of(mode_t mode);
    if (mode.code == CODE_SD) return slots_of(mode);
    return (HDR_W + int'(mode_m(mode.m_sel)) ** 2) / HD_LINE_W - 2;
  endfunction

  function automatic int line_w_of(mode_t mode);
    return (mode.code == CODE_SD) ? SD_LINE_SAMPLES : HD_LINE_W;
  endfunction

  function automatic logic [CLIENT_W-1:0] random_word(int index);
    logic [CLIENT_W-1:0] word;
    for (int i = 0; i < CLIENT_W / 32; i++) word[i*32+:32] = $urandom;
    word[31:0] = index;
    return word;
  endfunction

  // Builds the block, queues its beats and the words the receiver must deliver.
  function automatic void build_block(block_cfg_t cfg);
    int m;
    int k;
    int rows;
    int slots;
    int info_bits;
    bit info[];
    bit scramble[];
    logic [OH_W-1:0] overhead;
    logic [BIP_W-1:0] clean_bip;
    logic [BIP_W-1:0] dirty_bip;
    int flip;
    beat_t next_beat;
    word_t word;

    m = int'(mode_m(cfg.mode.m_sel));
    k = info_per_row(cfg.mode);
    rows = int'(mode_rows_per_beat(cfg.mode.m_sel));
    slots = slots_of(cfg.mode);
    info_bits = info_rows(cfg.mode) * k;
    info = new[info_bits];

    // Overhead
    overhead = '0;
    overhead[7:0] = 8'(cfg.count_field);
    overhead[15:8] = 8'(cfg.count_field);
    overhead[23:16] = 8'(cfg.count_field);
    if (cfg.copy_error >= 0) overhead[cfg.copy_error*8+:8] ^= 8'($urandom_range(1, 255));
    overhead[24] = cfg.remote_defect;
    overhead[25] = cfg.remote_uncorrectable;
    overhead[39:32] = cfg.bip_field_error ? ~sent_bip : sent_bip;
    overhead[47:40] = {2'b00, cfg.mode};
    overhead[79:48] = cfg.user;
    for (int i = 0; i < OH_W; i++) info[i] = overhead[i];

    // Payload slots spread by the sigma-delta rule
    for (int j = 0; j < slots; j++) begin
      logic [CLIENT_W-1:0] payload;
      payload = '0;
      if ((j + 1) * cfg.count / slots > j * cfg.count / slots) begin
        payload = random_word(word_index);
        word_index++;
      end
      for (int b = 0; b < CLIENT_W; b++) info[OH_W+j*CLIENT_W+b] = payload[b];
    end

    clean_bip = '0;
    for (int n = OH_W; n < OH_W + slots * CLIENT_W; n++) clean_bip[(n-OH_W)%BIP_W] ^= info[n];

    // Line errors seen by the receiver
    for (int e = 0; e < cfg.slot_errors; e++) begin
      flip = OH_W + $urandom_range(slots * CLIENT_W - 1);
      info[flip] = !info[flip];
    end
    for (int e = 0; e < cfg.stuff_errors; e++) begin
      flip = OH_W + slots * CLIENT_W + $urandom_range(info_bits - OH_W - slots * CLIENT_W - 1);
      info[flip] = !info[flip];
    end
    dirty_bip = '0;
    for (int n = OH_W; n < OH_W + slots * CLIENT_W; n++) dirty_bip[(n-OH_W)%BIP_W] ^= info[n];

    // Expected receive side
    if (cfg.count_field <= count_max_of(cfg.mode)) begin
      for (int j = 0; j < slots; j++) begin
        if ((j + 1) * cfg.count / slots > j * cfg.count / slots) begin
          for (int b = 0; b < CLIENT_W; b++) word.data[b] = info[OH_W+j*CLIENT_W+b];
          word.tuser = cfg.uncorrectable;
          word_expect_q.push_back(word);
        end
      end
    end
    oh_expect_q.push_back('{user: cfg.user,
                          status: {
                            cfg.mode,
                            1'(cfg.remote_uncorrectable),
                            1'(cfg.remote_defect),
                            8'((cfg.count_field <= count_max_of(cfg.mode)) ? cfg.count_field : 0)
                          }
                          });
    if (cfg.linked && !cfg.hdr_err && previous_valid && !previous_hdr_err) begin
      expect_bip_errors += $countones(overhead[39:32] ^ received_bip);
    end
    previous_valid = 1;
    previous_hdr_err = cfg.hdr_err;
    sent_bip = clean_bip;
    received_bip = dirty_bip;

    // Scrambler, restarted for every block
    scramble = new[info_bits];
    for (int n = 0; n < info_bits; n++) begin
      scramble[n] = (n < SCR_LEN) ? 1'b1 : scramble[n-SCR_LEN] ^ scramble[n-SCR_TAP];
    end

    // Rows with random parity columns, grouped into beats
    for (int b = 0; b < m / rows; b++) begin
      next_beat.data = '0;
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < m; c++) begin
          int n;
          n = (b * rows + r) * k + c;
          next_beat.data[r*m+c] = (c < k && n < info_bits) ? info[n] ^ scramble[n] : 1'($urandom);
        end
      end
      next_beat.beat = '{
          first: b == 0,
          last: b == m / rows - 1,
          linked: cfg.linked,
          chain_start: !cfg.linked,
          uncorrectable: cfg.uncorrectable,
          mode: cfg.mode,
          mfi: MFI_W'(mfi),
          row: ROW_W'(b * rows)
      };
      next_beat.hdr_err = cfg.hdr_err;
      beat_q.push_back(next_beat);
    end
    mfi++;
    sent_blocks++;
  endfunction

  function automatic block_cfg_t default_cfg(mode_t mode, bit linked);
    block_cfg_t cfg;
    cfg.mode = mode;
    cfg.count = $urandom_range(count_max_of(mode));
    cfg.count_field = cfg.count;
    cfg.copy_error = -1;
    cfg.uncorrectable = $urandom_range(3) == 0;
    cfg.linked = linked;
    cfg.hdr_err = 0;
    cfg.slot_errors = 0;
    cfg.stuff_errors = 0;
    cfg.bip_field_error = 0;
    cfg.user = $urandom;
    cfg.remote_defect = 1'($urandom);
    cfg.remote_uncorrectable = 1'($urandom);
    return cfg;
  endfunction

  // DRIVER
  // Block n starts at ceil(n * L / 1280) cycles, the full line rate, and its beats come
  // back to back (burst) or spread over the period.
  bit     burst;
  int     line_w;
  longint block_start_bits;
  longint cycle;

  always @(posedge clk) cycle++;

  task automatic send_blocks(mode_t mode);
    longint frame_bits;
    longint start_cycle;
    int     beats;
    int     spare;
    frame_bits = longint'(HDR_W) + longint'(mode_m(mode.m_sel)) ** 2;
    while (beat_q.size() != 0) begin
      start_cycle = (block_start_bits + line_w - 1) / line_w;
      while (cycle < start_cycle) @(negedge clk);
      beats = int'(mode_m(mode.m_sel) / mode_rows_per_beat(mode.m_sel));
      spare = int'((block_start_bits + frame_bits) / line_w - start_cycle) - beats - 1;
      for (int b = 0; b < beats; b++) begin
        beat_t next_beat;
        next_beat = beat_q.pop_front();
        if (!burst && spare > 0 && $urandom_range(3) == 0) begin
          int gap;
          gap = $urandom_range(1, spare);
          spare -= gap;
          repeat (gap) @(negedge clk);
        end
        beat_valid = 1'b1;
        beat_data = next_beat.data;
        beat = next_beat.beat;
        beat_hdr_err = next_beat.hdr_err;
        @(negedge clk);
        beat_valid = 1'b0;
      end
      block_start_bits += frame_bits;
    end
  endtask

  // A new mode starts on an empty FIFO, as after the drain frames of a mode change.
  task automatic align_start();
    @(negedge clk);
    while (fifo_level != '0) @(negedge clk);
    block_start_bits = (cycle + 2) * line_w;
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (srst && rx_tvalid) $fatal(1, "word out during soft reset");
      if (rx_tvalid) begin
        word_t expected;
        if (word_expect_q.size() == 0) $fatal(1, "unexpected word %0d", rx_tdata[31:0]);
        expected = word_expect_q.pop_front();
        if (rx_tdata !== expected.data) begin
          $fatal(1, "word %0d, expected %0d", rx_tdata[31:0], expected.data[31:0]);
        end
        if (rx_tuser !== expected.tuser) $fatal(1, "tuser of word %0d", rx_tdata[31:0]);
        if (!payload_valid || payload_word !== rx_tdata || !word_out) $fatal(1, "payload port");
        seen_words++;
      end
      seen_bip_errors += int'(bip_err_add);
      if (int'(fifo_level) > max_level) max_level = int'(fifo_level);
    end
  end

  // Overhead registers hold the block's fields in the cycle after its block pulse.
  always @(posedge clk) begin
    if (rst_n && !srst && block_out) begin
      oh_expect_t expected;
      seen_blocks++;
      expected = oh_expect_q.pop_front();
      @(posedge clk);
      if (oh_user !== expected.user || oh_status !== expected.status) begin
        $fatal(1, "overhead registers %h %h, expected %h %h", oh_user, oh_status, expected.user,
               expected.status);
      end
    end
  end

  task automatic finish_run(string name);
    repeat (300) @(posedge clk);
    if (word_expect_q.size() != 0) $fatal(1, "%s: %0d words missing", name, word_expect_q.size());
    if (oh_expect_q.size() != 0) $fatal(1, "%s: %0d blocks missing", name, oh_expect_q.size());
    if (seen_bip_errors != expect_bip_errors) begin
      $fatal(1, "%s: %0d BIP errors, expected %0d", name, seen_bip_errors, expect_bip_errors);
    end
    $display("%s: %0d blocks, %0d words, %0d BIP errors, FIFO peak %0d", name, seen_blocks,
             seen_words, seen_bip_errors, max_level);
    seen_words = 0;
    seen_blocks = 0;
    seen_bip_errors = 0;
    expect_bip_errors = 0;
    max_level = 0;
  endtask

  // TESTS
  task automatic test_modes();
    mode_t mode;
    block_cfg_t cfg;
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      for (int t_index = 0; t_index < T_NUM; t_index++) begin
        mode = '{t_sel: t_sel_e'(t_index), m_sel: m_sel_e'(m_index), code: CODE_HD};
        if (slots_of(mode) != int'(mode_slots(mode))) $fatal(1, "tb slot count");
        if (count_max_of(mode) != int'(mode_count_max(mode))) $fatal(1, "tb count limit");
        for (int i = 0; i < 5; i++) begin
          cfg = default_cfg(mode, i != 0);
          if (i == 2) cfg.count = count_max_of(mode);
          if (i == 3) cfg.count = 0;
          cfg.count_field = cfg.count;
          build_block(cfg);
        end
        burst = (t_index != 1);
        align_start();
        send_blocks(mode);
      end
    end
    finish_run("every mode");
  endtask

  // Full payload in the largest mode with back to back beats fills the FIFO the most.
  task automatic test_full_rate();
    mode_t mode;
    block_cfg_t cfg;
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      mode = '{t_sel: T_2, m_sel: m_sel_e'(m_index), code: CODE_HD};
      for (int i = 0; i < 6; i++) begin
        cfg = default_cfg(mode, i != 0);
        cfg.count = count_max_of(mode);
        cfg.count_field = cfg.count;
        build_block(cfg);
      end
      burst = 1;
      align_start();
      send_blocks(mode);
    end
    finish_run("full rate");
  endtask

  task automatic test_overhead_and_bip();
    mode_t mode;
    block_cfg_t cfg;
    for (int round = 0; round < 3; round++) begin
      mode = '{
          t_sel: t_sel_e'($urandom_range(2)),
          m_sel: m_sel_e'($urandom_range(4)),
          code: CODE_HD
      };
      for (int i = 0; i < 12; i++) begin
        cfg = default_cfg(mode, i != 0 && i != 6);
        cfg.slot_errors = (i % 2 == 1 || i == 8) ? $urandom_range(1, 9) : 0;
        cfg.stuff_errors = (i % 3 == 0) ? $urandom_range(1, 3) : 0;
        cfg.bip_field_error = (i == 4);
        cfg.copy_error = (i % 4 == 1) ? $urandom_range(2) : -1;
        cfg.hdr_err = (i == 8);
        if (i == 10)
          cfg.count_field = count_max_of(mode) + 1 + $urandom_range(255 - count_max_of(mode) - 1);
        build_block(cfg);
      end
      burst = round != 1;
      align_start();
      send_blocks(mode);
    end
    finish_run("overhead and BIP");
  endtask

  task automatic test_soft_reset();
    mode_t mode;
    block_cfg_t cfg;
    int beats;
    for (int round = 0; round < 4; round++) begin
      mode = '{
          t_sel: t_sel_e'($urandom_range(2)),
          m_sel: m_sel_e'($urandom_range(4)),
          code: CODE_HD
      };
      beats = int'(mode_m(mode.m_sel) / mode_rows_per_beat(mode.m_sel));
      for (int i = 0; i < 3; i++) begin
        cfg = default_cfg(mode, i != 0);
        cfg.count = count_max_of(mode);
        cfg.count_field = cfg.count;
        build_block(cfg);
      end
      burst = 1;
      align_start();
      fork
        send_blocks(mode);
        begin
          // Reset in the middle of the second block, then drop everything the source still holds.
          repeat (beats + $urandom_range(beats)) @(posedge clk);
          @(negedge clk);
          srst = 1'b1;
        end
      join_any
      disable fork;
      beat_valid = 1'b0;
      beat_q.delete();
      word_expect_q.delete();
      oh_expect_q.delete();
      previous_valid = 0;
      repeat ($urandom_range(1, 5)) @(negedge clk);

      // Odd rounds resend a block tail after the reset, which must be ignored.
      if (round % 2 == 1) begin
        cfg = default_cfg(mode, 1);
        build_block(cfg);
        repeat (beats / 2) void'(beat_q.pop_front());
        word_expect_q.delete();
        oh_expect_q.delete();
        previous_valid = 0;
        srst = 1'b0;
        while (beat_q.size() != 0) begin
          beat_valid = 1'b1;
          {beat_data, beat, beat_hdr_err} = {beat_q[0].data, beat_q[0].beat, beat_q[0].hdr_err};
          void'(beat_q.pop_front());
          @(negedge clk);
        end
        beat_valid = 1'b0;
      end

      // A first beat in the first cycle after the reset ends.
      for (int i = 0; i < 3; i++) begin
        cfg = default_cfg(mode, 1);
        cfg.slot_errors = $urandom_range(4);
        build_block(cfg);
      end
      srst = 1'b0;
      block_start_bits = cycle * line_w;
      send_blocks(mode);
      finish_run($sformatf("soft reset %0d", round));
    end
  endtask

  // The block reset lasts exactly one cycle, in the second block, and the next block starts in
  // the first cycle after it. The last round runs the SD build.
  task automatic test_block_reset();
    mode_t mode;
    block_cfg_t cfg;
    int beats;
    for (int round = 0; round < 4; round++) begin
      sd_active = round == 3;
      if (sd_active) mode = MODE_RESET_SD;
      else begin
        mode = '{
            t_sel: t_sel_e'($urandom_range(2)),
            m_sel: m_sel_e'($urandom_range(4)),
            code: CODE_HD
        };
      end
      line_w = line_w_of(mode);
      beats = int'(mode_m(mode.m_sel) / mode_rows_per_beat(mode.m_sel));
      for (int i = 0; i < 3; i++) begin
        cfg = default_cfg(mode, i != 0);
        cfg.count = count_max_of(mode);
        cfg.count_field = cfg.count;
        build_block(cfg);
      end
      burst = 1;
      align_start();
      fork
        send_blocks(mode);
        begin
          repeat (beats + $urandom_range(beats)) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      beat_valid = 1'b0;
      beat_q.delete();
      word_expect_q.delete();
      oh_expect_q.delete();
      previous_valid = 0;
      @(negedge clk);
      rst_n = 1'b1;

      for (int i = 0; i < 3; i++) begin
        cfg = default_cfg(mode, 1);
        cfg.slot_errors = $urandom_range(4);
        build_block(cfg);
      end
      block_start_bits = cycle * line_w;
      send_blocks(mode);
      finish_run($sformatf("one-cycle block reset %0d", round));
    end
    sd_active = 1'b0;
    line_w = HD_LINE_W;
  endtask

  // Every SD block ends with 545 stuff bits and 17 parity rows, more than a slot, and no word
  // may come from them.
  task automatic test_sd();
    mode_t mode;
    block_cfg_t cfg;
    mode = MODE_RESET_SD;
    if (slots_of(mode) != int'(mode_slots(mode))) $fatal(1, "tb SD slot count");
    sd_active = 1'b1;
    line_w = line_w_of(mode);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 12; i++) begin
        cfg = default_cfg(mode, i != 0 && i != 7);
        if (i % 4 == 2) cfg.count = count_max_of(mode);
        if (i == 3) cfg.count = 0;
        cfg.count_field = cfg.count;
        cfg.slot_errors = (i % 2 == 1) ? $urandom_range(1, 9) : 0;
        cfg.stuff_errors = (i % 3 == 0) ? $urandom_range(1, 3) : 0;
        cfg.bip_field_error = (i == 4);
        cfg.copy_error = (i % 4 == 1) ? $urandom_range(2) : -1;
        cfg.hdr_err = (i == 8);
        if (i == 10)
          cfg.count_field = count_max_of(mode) + 1 + $urandom_range(200 - count_max_of(mode) - 1);
        build_block(cfg);
      end
      burst = round == 0;
      align_start();
      send_blocks(mode);
    end
    finish_run("SD blocks");
    sd_active = 1'b0;
    line_w = HD_LINE_W;
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    srst = 1'b0;
    beat_valid = 1'b0;
    beat_data = '0;
    beat = '0;
    beat_hdr_err = 1'b0;
    cycle = 0;
    sd_active = 1'b0;
    line_w = HD_LINE_W;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_modes();
    test_full_rate();
    test_overhead_and_bip();
    test_soft_reset();
    test_block_reset();
    test_sd();

    $display("TEST PASSED");
    $finish;
  end

endmodule
