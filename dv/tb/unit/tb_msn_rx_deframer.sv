// Unit testbench of the receive deframer with a behavioural line and aligner.
module tb_msn_rx_deframer;
  import msn_pkg::*;

  localparam int LINE_W = HD_LINE_W;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int CODE_W = HDR_W - ALIGN_W;
  localparam int LOSS_LAG_WORDS = 2;  // aligner loss after a reported start, late-loss case
  localparam int SRST_OFFSET_WORDS = 20;  // soft reset this far into a frame
  localparam int SRST_CYCLES = 3;

  // Header codewords (bits 64 to 127) computed with the galois package for these field words.
  localparam logic [HDR_FIELD_W-1:0] GOLDEN_FIELDS[3] = '{
      45'h14BFE512987F,
      45'h02FB5C5C42F6,
      45'h026417AB214D
  };
  localparam logic [CODE_W-1:0] GOLDEN_CODES[3] = '{
      64'hC4A4B4BFE512987F,
      64'h153DA2FB5C5C42F6,
      64'h33D0A26417AB214D
  };

  // DUT
  logic                      clk;
  logic                      rst_n;
  logic                      srst;
  logic     [    LINE_W-1:0] line_data;
  logic                      line_valid;
  logic                      frame_start;
  logic     [LINE_POS_W-1:0] frame_pos;
  logic                      sync;
  m_sel_e                    m_sel;
  logic                      loss;
  logic                      len_update;
  m_sel_e                    len_m_sel;
  logic                      beat_valid;
  logic     [    BEAT_W-1:0] beat_data;
  rx_beat_t                  beat;
  logic                      beat_hdr_err;
  logic                      hdr_decided;
  logic                      hdr_err;
  logic                      lom;
  logic                      mode_change;
  mode_t                     rx_mode;
  logic                      rx_mode_valid;

  msn_rx_deframer u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst         (srst),
      .i_data         (line_data),
      .i_valid        (line_valid),
      .i_frame_start  (frame_start),
      .i_frame_pos    (frame_pos),
      .i_sync         (sync),
      .i_m_sel        (m_sel),
      .i_loss         (loss),
      .o_len_update   (len_update),
      .o_len_m_sel    (len_m_sel),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat         (beat),
      .o_beat_hdr_err (beat_hdr_err),
      .o_hdr_decided  (hdr_decided),
      .o_hdr_err      (hdr_err),
      .o_lom          (lom),
      .o_mode_change  (mode_change),
      .o_rx_mode      (rx_mode),
      .o_rx_mode_valid(rx_mode_valid)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Second decoder instance for a high-volume check of the header code alone.
  localparam int DECODER_VECTORS = 200_000;

  logic                     check_valid;
  logic        [CODE_W-1:0] check_code;
  logic        [      31:0] check_tag;
  logic                     check_out_valid;
  logic                     check_ok;
  hdr_fields_t              check_fields;
  logic        [       2:0] check_errors;
  logic        [      31:0] check_out_tag;

  msn_hdr_decoder #(
      .TAG_W(32)
  ) u_decoder_check (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (check_valid),
      .i_code  (check_code),
      .i_tag   (check_tag),
      .o_valid (check_out_valid),
      .o_ok    (check_ok),
      .o_fields(check_fields),
      .o_errors(check_errors),
      .o_tag   (check_out_tag)
  );

  // HEADER CODE
  function automatic logic [HDR_W-1:0] encode_header(hdr_fields_t fields);
    logic [HDR_BCH_PAR_W-1:0] remainder;
    logic feedback;
    logic [HDR_W-1:0] header;
    header = '0;
    header[ALIGN_W-1:0] = ALIGN_WORD;
    remainder = '0;
    for (int k = 0; k < HDR_FIELD_W; k++) begin
      header[ALIGN_W+k] = fields[k];
      feedback = fields[k] ^ remainder[HDR_BCH_PAR_W-1];
      remainder = {remainder[HDR_BCH_PAR_W-2:0], 1'b0}
          ^ (feedback ? HDR_GEN_POLY[HDR_BCH_PAR_W-1:0] : '0);
    end
    for (int i = 0; i < HDR_BCH_PAR_W; i++) begin
      header[ALIGN_W+HDR_FIELD_W+i] = remainder[HDR_BCH_PAR_W-1-i];
    end
    header[HDR_W-1] = ^header[HDR_W-2:ALIGN_W];
    return header;
  endfunction

  function automatic mode_t make_mode(m_sel_e m_value, t_sel_e t_value);
    return '{t_sel: t_value, m_sel: m_value, code: CODE_HD};
  endfunction

  function automatic t_sel_e random_t();
    return t_sel_e'($urandom_range(2));
  endfunction

  // FRAMES AND EXPECTATIONS
  typedef struct {
    m_sel_e           m_sel;         // length on the line
    hdr_fields_t      fields;        // transmitted header fields
    int               hdr_errors;    // bit errors in header bits 64 to 127
    bit               error_parity;  // one of them hits header bit 127
    bit               reported;      // the aligner reports the start
    bit               late_loss;     // the aligner declares loss just after the start
    bit               srst_inside;   // a soft reset hits the middle of this frame
    bit               emit;
    mode_t            mode;
    logic [MFI_W-1:0] mfi;
    bit               chain_start;
    bit               linked;
    bit               hdr_err;
  } frame_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    rx_beat_t          beat;
    bit                hdr_err;
    int                frame_id;
  } beat_exp_t;

  typedef struct {
    longint pos;
    m_sel_e m_sel;
  } start_t;

  bit        line_q         [$];
  longint    sent_bits;
  start_t    start_q        [$];
  longint    loss_q         [$];
  start_t    srst_q         [$];
  int        srst_frame_q   [$];
  int        frame_id;
  int        srst_left;
  beat_exp_t expect_q       [$];
  m_sel_e    expect_len_q   [$];
  mode_t     expect_switch_q[$];
  int        expect_hdr_err;
  int        expect_lom;
  int        seen_hdr_err;
  int        seen_lom;
  int        seen_beats;
  int        seen_frames;
  int        valid_percent;
  bit        driving;
  bit        sync_level;

  function automatic longint stream_end();
    return sent_bits + longint'(line_q.size());
  endfunction

  function automatic frame_t make_frame(m_sel_e m_value, mode_t mode, logic [MFI_W-1:0] mfi,
                                        bit chain_start, bit linked);
    frame_t frame;
    frame.m_sel = m_value;
    frame.fields = '{
        reserved: '0,
        next_mode: mode,
        drain: '0,
        chain_start: chain_start,
        mode: mode,
        mfi: mfi
    };
    frame.hdr_errors = 0;
    frame.error_parity = 0;
    frame.reported = 1;
    frame.late_loss = 0;
    frame.srst_inside = 0;
    frame.emit = 1;
    frame.mode = mode;
    frame.mfi = mfi;
    frame.chain_start = chain_start;
    frame.linked = linked;
    frame.hdr_err = 0;
    return frame;
  endfunction

  function automatic void add_junk(int bits);
    for (int i = 0; i < bits; i++) line_q.push_back(1'($urandom));
  endfunction

  // Junk that puts the next frame start at the given offset inside a line word.
  function automatic void add_junk_to_offset(int offset, int extra_words);
    int now_offset;
    int bits;
    now_offset = int'(stream_end() % LINE_W);
    bits = (offset - now_offset + LINE_W) % LINE_W + extra_words * LINE_W;
    add_junk(bits);
  endfunction

  function automatic void add_loss();
    loss_q.push_back(stream_end());
  endfunction

  function automatic void add_frame(frame_t frame);
    longint start;
    logic [HDR_W-1:0] header;
    int m;
    int rows_per_beat;
    int bits_per_beat;
    int flip;
    logic [HDR_W-1:0] flipped;
    logic [BEAT_W-1:0] data;
    beat_exp_t expected;

    start   = stream_end();
    header  = encode_header(frame.fields);
    flipped = '0;
    if (frame.error_parity) flipped[HDR_W-1] = 1'b1;
    for (int e = int'(frame.error_parity); e < frame.hdr_errors; e++) begin
      do flip = ALIGN_W + $urandom_range(CODE_W - 1); while (flipped[flip]);
      flipped[flip] = 1'b1;
    end
    header ^= flipped;
    for (int i = 0; i < HDR_W; i++) line_q.push_back(header[i]);

    m = int'(mode_m(frame.m_sel));
    rows_per_beat = int'(mode_rows_per_beat(frame.m_sel));
    bits_per_beat = m * rows_per_beat;
    for (int b = 0; b < m / rows_per_beat; b++) begin
      data = '0;
      for (int i = 0; i < bits_per_beat; i += 32) begin
        logic [31:0] random_word;
        random_word = $urandom;
        for (int j = 0; j < 32 && i + j < bits_per_beat; j++) begin
          data[i+j] = random_word[j];
          line_q.push_back(random_word[j]);
        end
      end
      if (frame.emit) begin
        expected.data = data;
        expected.hdr_err = frame.hdr_err;
        expected.frame_id = frame_id;
        expected.beat = '{
            first: b == 0,
            last: b == m / rows_per_beat - 1,
            linked: frame.linked,
            chain_start: frame.chain_start,
            uncorrectable: 1'b0,
            mode: frame.mode,
            mfi: frame.mfi,
            row: ROW_W'(b * rows_per_beat)
        };
        expect_q.push_back(expected);
      end
    end

    if (frame.reported) start_q.push_back('{pos: start, m_sel: frame.m_sel});
    if (frame.late_loss) loss_q.push_back(start + longint'(LOSS_LAG_WORDS * LINE_W));
    if (frame.srst_inside) begin
      srst_q.push_back('{pos: start + longint'(SRST_OFFSET_WORDS * LINE_W), m_sel: frame.m_sel});
      srst_frame_q.push_back(frame_id);
    end
    frame_id++;
    if (frame.reported && frame.hdr_err) expect_hdr_err++;
  endfunction

  // A run of clean frames after sync, ended by a loss.
  function automatic void add_segment(m_sel_e m_value, t_sel_e t_value, int frames,
                                      logic [MFI_W-1:0] first_mfi, bit first_chain_start);
    mode_t mode;
    mode = make_mode(m_value, t_value);
    for (int i = 0; i < frames; i++) begin
      add_frame(make_frame(
                m_value, mode, first_mfi + MFI_W'(i), (i == 0) && first_chain_start, i != 0));
    end
    add_loss();
    add_junk(LINE_W + $urandom_range(LINE_W));
  endfunction

  // HEADER DECISION TIMING
  // The decision pulse comes seven cycles after the word that ends the header reaches the
  // deframer. With the aligner's five cycles this is D_H = 13 from the line.
  localparam int DECISION_LAG = 7;
  bit     decision_checks = 1'b1;
  longint hdr_end_q              [$];
  longint decide_q               [$];
  int     seen_decisions = 0;

  always @(negedge clk) begin
    if (rst_n && !srst && decision_checks) begin
      if (hdr_decided) begin
        if (decide_q.size() == 0 || decide_q[0] != longint'(cycles))
          $fatal(
              1,
              "header decision in cycle %0d, expected %0d",
              cycles,
              decide_q.size() != 0 ? decide_q[0] : -1
          );
        void'(decide_q.pop_front());
        seen_decisions++;
      end else if (decide_q.size() != 0 && decide_q[0] <= longint'(cycles)) begin
        $fatal(1, "header decision missing in cycle %0d", decide_q[0]);
      end
    end
  end

  // ALIGNER MODEL
  always @(negedge clk) begin
    line_valid  = 1'b0;
    frame_start = 1'b0;
    loss        = 1'b0;
    if (driving && line_q.size() >= LINE_W && $urandom_range(99) < valid_percent) begin
      line_valid = 1'b1;
      for (int i = 0; i < LINE_W; i++) line_data[i] = line_q.pop_front();
      if (start_q.size() != 0 && start_q[0].pos < sent_bits + LINE_W) begin
        if (start_q[0].pos < sent_bits) $fatal(1, "tb: frame start skipped");
        frame_start = 1'b1;
        frame_pos = LINE_POS_W'(start_q[0].pos - sent_bits);
        m_sel = start_q[0].m_sel;
        sync_level = 1'b1;
        hdr_end_q.push_back(start_q[0].pos + longint'(HDR_W - 1));
        void'(start_q.pop_front());
      end
      if (hdr_end_q.size() != 0 && hdr_end_q[0] < sent_bits + LINE_W) begin
        decide_q.push_back(longint'(cycles) + longint'(DECISION_LAG));
        void'(hdr_end_q.pop_front());
      end
      if (loss_q.size() != 0 && loss_q[0] < sent_bits + LINE_W) begin
        loss = 1'b1;
        sync_level = 1'b0;
        void'(loss_q.pop_front());
      end
      if (srst_q.size() != 0 && srst_q[0].pos < sent_bits + LINE_W) begin
        srst_left = SRST_CYCLES;
        void'(srst_q.pop_front());
      end
      sent_bits += LINE_W;
    end
    sync = sync_level;

    // The reset cuts the frame it hits, later frames restart from the aligner.
    if (srst_left > 0) begin
      if (!srst) begin
        while (expect_q.size() != 0 && expect_q[0].frame_id <= srst_frame_q[0]) begin
          void'(expect_q.pop_front());
        end
        void'(srst_frame_q.pop_front());
      end
      srst = 1'b1;
      srst_left--;
    end else begin
      srst = 1'b0;
    end
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (beat_valid) begin
        beat_exp_t expected;
        if (expect_q.size() == 0) $fatal(1, "unexpected beat row %0d mfi %0d", beat.row, beat.mfi);
        expected = expect_q.pop_front();
        if (beat !== expected.beat) begin
          $fatal(1, "beat sideband %p, expected %p", beat, expected.beat);
        end
        if (beat_hdr_err !== expected.hdr_err)
          $fatal(1, "beat header error flag mfi %0d", beat.mfi);
        if (beat_data !== expected.data) begin
          for (int i = 0; i < BEAT_W; i++) begin
            if (beat_data[i] !== expected.data[i]) begin
              $fatal(1, "beat data bit %0d mfi %0d row %0d", i, beat.mfi, beat.row);
            end
          end
        end
        seen_beats++;
        if (beat.last) seen_frames++;
      end
      if (hdr_err) seen_hdr_err++;
      if (lom) seen_lom++;
      if (len_update) begin
        if (expect_len_q.size() == 0) $fatal(1, "unexpected length update");
        if (len_m_sel !== expect_len_q[0]) $fatal(1, "length update %0d", len_m_sel);
        void'(expect_len_q.pop_front());
      end
    end
  end

  // A switch must show the new mode in the cycle after the pulse.
  always @(posedge clk) begin
    if (rst_n && !srst && mode_change) begin
      if (expect_switch_q.size() == 0) $fatal(1, "unexpected mode change");
      @(posedge clk);
      if (!rx_mode_valid || rx_mode !== expect_switch_q[0])
        $fatal(1, "mode after switch %p", rx_mode);
      void'(expect_switch_q.pop_front());
    end
  end

  // RUN
  task automatic run_stream(string name, int percent);
    valid_percent = percent;
    driving = 1'b1;
    while (line_q.size() >= LINE_W) @(posedge clk);
    driving = 1'b0;
    line_q.delete();
    repeat (40) @(posedge clk);
    if (expect_q.size() != 0) $fatal(1, "%s: %0d beats missing", name, expect_q.size());
    if (start_q.size() != 0 || loss_q.size() != 0 || srst_q.size() != 0) begin
      $fatal(1, "%s: aligner events left", name);
    end
    if (seen_hdr_err != expect_hdr_err) begin
      $fatal(1, "%s: %0d header errors, expected %0d", name, seen_hdr_err, expect_hdr_err);
    end
    if (seen_lom != expect_lom) $fatal(1, "%s: %0d LOM, expected %0d", name, seen_lom, expect_lom);
    if (expect_len_q.size() != 0) $fatal(1, "%s: length update missing", name);
    if (expect_switch_q.size() != 0) $fatal(1, "%s: mode change missing", name);
    $display("%s: %0d frames, %0d beats, %0d header errors, %0d LOM", name, seen_frames,
             seen_beats, seen_hdr_err, seen_lom);
    seen_frames = 0;
    seen_beats  = 0;
  endtask

  // TESTS
  task automatic test_positions_256();
    // Ten frames at m = 256 step the start by 384 bits, so 128 offsets cover every position.
    for (int residue = 0; residue < 128; residue++) begin
      add_junk_to_offset(residue + 128 * $urandom_range(9), 1);
      add_segment(M_256, random_t(), 10, MFI_W'($urandom), 1'($urandom));
    end
    run_stream("positions m=256", 100);
    for (int residue = 0; residue < 128; residue += 9) begin
      add_junk_to_offset(residue + 128 * $urandom_range(9), 1);
      add_segment(M_256, random_t(), 10, MFI_W'($urandom), 1'($urandom));
    end
    run_stream("positions m=256 with gaps", 70);
  endtask

  task automatic test_positions_other();
    int offsets[] = '{0, 1, 63, 64, 127, 128, 1151, 1152, 1153, 1216, 1217, 1279};
    for (int m_index = 1; m_index < NUM_M; m_index++) begin
      foreach (offsets[i]) begin
        add_junk_to_offset(offsets[i], $urandom_range(1));
        add_segment(m_sel_e'(m_index), random_t(), 3, MFI_W'($urandom), 1'($urandom));
      end
      for (int i = 0; i < 4; i++) begin
        add_junk_to_offset($urandom_range(LINE_W - 1), 1);
        add_segment(m_sel_e'(m_index), random_t(), 3, MFI_W'($urandom), 1'($urandom));
      end
      run_stream($sformatf("positions m=%0d", mode_m(m_sel_e'(m_index))), 100 - 15 * (m_index % 2));
    end
  endtask

  task automatic test_header_errors();
    mode_t mode;
    frame_t frame;
    logic [MFI_W-1:0] mfi;

    // Three errors are corrected, four are detected and the frame is predicted.
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      mode = make_mode(m_sel_e'(m_index), random_t());
      mfi  = MFI_W'($urandom);
      add_junk_to_offset($urandom_range(LINE_W - 1), 1);
      for (int i = 0; i < 12; i++) begin
        frame = make_frame(mode.m_sel, mode, mfi + MFI_W'(i), 1'b0, i != 0);
        frame.hdr_errors = (i % 3 == 1) ? 4 : (i % 3 == 2) ? 3 : int'($urandom_range(2));
        frame.error_parity = (i % 4 == 2);
        frame.hdr_err = frame.hdr_errors == 4;
        if (i == 0) frame.hdr_errors = 3;
        add_frame(frame);
      end
      add_loss();
      add_junk(LINE_W);
    end
    run_stream("header errors", 100);

    // An undecodable first header leaves the frame without a mode, so it is not emitted.
    mode = make_mode(M_320, T_3);
    add_junk_to_offset(700, 1);
    for (int i = 0; i < 4; i++) begin
      frame = make_frame(mode.m_sel, mode, MFI_W'(200 + i), 1'b0, i > 1);
      if (i == 0) begin
        frame.hdr_errors = 4;
        frame.hdr_err = 1;
        frame.emit = 0;
      end
      add_frame(frame);
    end
    add_loss();
    add_junk(LINE_W);
    run_stream("first header error", 100);
  endtask

  task automatic test_lom();
    mode_t mode;
    frame_t frame;
    logic [MFI_W-1:0] sent[] = '{10, 11, 12, 40, 41, 42, 43, 99, 45, 46, 0, 1, 2};
    logic [MFI_W-1:0] shown[] = '{10, 11, 12, 13, 41, 42, 43, 44, 45, 46, 47, 1, 2};
    bit linked[] = '{0, 1, 1, 1, 0, 1, 1, 1, 1, 1, 0, 0, 1};
    mode = make_mode(M_384, T_2);
    add_junk_to_offset(5, 1);
    foreach (sent[i]) begin
      // Index 0 comes with chain start, as after a transmitter restart.
      frame = make_frame(mode.m_sel, mode, sent[i], sent[i] == 0 && i > 0, linked[i]);
      frame.mfi = shown[i];
      add_frame(frame);
    end
    expect_lom += 5;
    add_loss();
    add_junk(LINE_W);
    run_stream("lom", 100);
  endtask

  task automatic test_mode_without_drain();
    mode_t  mode;
    mode_t  other;
    frame_t frame;
    mode  = make_mode(M_448, T_4);
    other = make_mode(M_448, T_2);
    add_junk_to_offset(1200, 1);
    for (int i = 0; i < 6; i++) begin
      frame = make_frame(mode.m_sel, mode, MFI_W'(250 + i), 1'b0, i != 0);
      if (i == 3) begin
        frame.fields.mode = other;
        frame.fields.next_mode = other;
        frame.hdr_err = 1;
      end
      add_frame(frame);
    end
    add_loss();
    add_junk(LINE_W);
    run_stream("mode change without drain", 100);
  endtask

  // Eight drain frames, then the new mode with chain start.
  task automatic add_drain(mode_t from, mode_t to, logic [MFI_W-1:0] first_mfi, int error_mask,
                           int percent);
    frame_t frame;
    logic [MFI_W-1:0] mfi;
    mfi = first_mfi;
    add_junk_to_offset($urandom_range(LINE_W - 1), 1);
    for (int i = 0; i < 3; i++) begin
      add_frame(make_frame(from.m_sel, from, mfi, 1'b0, i != 0));
      mfi++;
    end
    for (int drain = DRAIN_FRAMES; drain >= 1; drain--) begin
      frame = make_frame(from.m_sel, from, mfi, 1'b0, 1'b1);
      frame.fields.drain = DRAIN_W'(drain);
      frame.fields.next_mode = to;
      if (error_mask[drain]) begin
        frame.hdr_errors = 4;
        frame.hdr_err = 1;
      end
      add_frame(frame);
      mfi++;
    end
    for (int i = 0; i < 3; i++) begin
      frame = make_frame(to.m_sel, to, mfi, i == 0, i != 0);
      if (i == 0 && error_mask[0]) begin
        frame.hdr_errors = 4;
        frame.hdr_err = 1;
      end
      add_frame(frame);
      mfi++;
    end
    add_loss();
    add_junk(LINE_W);
    expect_len_q.push_back(to.m_sel);
    expect_switch_q.push_back(to);
    run_stream($sformatf("drain m=%0d to m=%0d", mode_m(from.m_sel), mode_m(to.m_sel)), percent);
  endtask

  task automatic test_drain();
    add_drain(make_mode(M_512, T_2), make_mode(M_256, T_4), 8'd250, 0, 100);
    // Only drain headers 6, 4, 3 and 2 decode, and the first new header is predicted.
    add_drain(make_mode(M_256, T_3), make_mode(M_384, T_2), 8'd17, 'b1_1010_0011, 100);
    add_drain(make_mode(M_384, T_2), make_mode(M_448, T_3), 8'd100, 'b0_0000_0100, 80);
    add_drain(make_mode(M_448, T_3), make_mode(M_320, T_3), 8'd3, 0, 100);
  endtask

  // A t change at one m whose countdown headers were mostly lost. Bit d of drain_errors corrupts
  // the header of drain d and bit i of new_errors that of new frame i. New frame taken_at is the
  // first the receiver shows in the new mode, and the frames before it keep the old mode. Two
  // agreeing countdown headers make it a normal switch, with its length update.
  task automatic add_lost_countdown(mode_t from, mode_t to, int drain_errors, int new_errors,
                                    int taken_at, bit agreeing, int percent);
    frame_t frame;
    logic [MFI_W-1:0] mfi;
    string name;
    mfi = MFI_W'($urandom);
    add_junk_to_offset($urandom_range(LINE_W - 1), 1);
    for (int i = 0; i < 3; i++) begin
      add_frame(make_frame(from.m_sel, from, mfi, 1'b0, i != 0));
      mfi++;
    end
    for (int drain = DRAIN_FRAMES; drain >= 1; drain--) begin
      frame = make_frame(from.m_sel, from, mfi, 1'b0, 1'b1);
      frame.fields.drain = DRAIN_W'(drain);
      frame.fields.next_mode = to;
      if (drain_errors[drain]) begin
        frame.hdr_errors = 4;
        frame.hdr_err = 1;
      end
      add_frame(frame);
      mfi++;
    end
    for (int i = 0; i < taken_at + 3; i++) begin
      frame = make_frame(to.m_sel, to, mfi, i == 0, i > taken_at);
      if (new_errors[i]) frame.hdr_errors = 4;
      if (i < taken_at) begin
        frame.mode = from;
        frame.chain_start = 1'b0;
        frame.linked = 1'b1;
      end
      frame.hdr_err = new_errors[i] || (i < taken_at);
      add_frame(frame);
      mfi++;
    end
    add_loss();
    add_junk(LINE_W);
    expect_switch_q.push_back(to);
    if (agreeing) expect_len_q.push_back(to.m_sel);
    name = $sformatf(
        "lost countdown m=%0d t=%0d to t=%0d, drain errors %b, new errors %b",
        mode_m(
            from.m_sel
        ),
        mode_t_value(
            from.t_sel
        ),
        mode_t_value(
            to.t_sel
        ),
        drain_errors[DRAIN_FRAMES:1],
        new_errors[3:0]
    );
    run_stream(name, percent);
  endtask

  function automatic mode_t other_t(mode_t mode);
    mode_t other;
    other = mode;
    other.t_sel = t_sel_e'((int'(mode.t_sel) + 1 + $urandom_range(1)) % 3);
    return other;
  endfunction

  task automatic test_lost_countdown();
    mode_t from;
    int all_drain;
    all_drain = ((1 << DRAIN_FRAMES) - 1) << 1;

    // One countdown header left, for each drain value.
    for (int kept = 1; kept <= DRAIN_FRAMES; kept++) begin
      from = make_mode(m_sel_e'($urandom_range(NUM_M - 1)), random_t());
      // The first new header confirms it.
      add_lost_countdown(from, other_t(from), all_drain & ~(1 << kept), 0, 0, 0, 100);
      // The first new header is lost as well, so the next two decoded headers decide.
      add_lost_countdown(from, other_t(from), all_drain & ~(1 << kept), 'b1, 2, 0, 85);
    end

    // No countdown header left.
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      from = make_mode(m_sel_e'(m_index), random_t());
      add_lost_countdown(from, other_t(from), all_drain, 0, 1, 0, 100);
      add_lost_countdown(from, other_t(from), all_drain, 'b010, 3, 0, 90);
    end

    // One lost countdown header leaves two that agree, so the switch is the normal one.
    from = make_mode(M_320, T_4);
    add_lost_countdown(from, other_t(from), 1 << $urandom_range(1, DRAIN_FRAMES), 0, 0, 1, 100);
  endtask

  // A far-end restart into another t at the same m, and new-mode headers that are not adjacent.
  task automatic test_mode_without_countdown();
    mode_t  from;
    mode_t  to;
    frame_t frame;
    from = make_mode(M_384, T_2);
    to   = make_mode(M_384, T_4);
    add_junk_to_offset(17, 1);
    for (int i = 0; i < 4; i++) begin
      add_frame(make_frame(from.m_sel, from, MFI_W'(70 + i), 1'b0, i != 0));
    end
    frame = make_frame(to.m_sel, to, MFI_W'(5), 1'b1, 1'b1);
    frame.mode = from;
    frame.mfi = MFI_W'(74);
    frame.chain_start = 1'b0;
    frame.hdr_err = 1;
    add_frame(frame);
    frame = make_frame(to.m_sel, to, MFI_W'(6), 1'b0, 1'b0);
    add_frame(frame);
    for (int i = 0; i < 2; i++) begin
      add_frame(make_frame(to.m_sel, to, MFI_W'(7 + i), 1'b0, 1'b1));
    end
    add_loss();
    add_junk(LINE_W);
    expect_switch_q.push_back(to);
    run_stream("restart into another t", 100);

    add_junk_to_offset(900, 1);
    for (int i = 0; i < 9; i++) begin
      frame = make_frame(from.m_sel, from, MFI_W'(i), 1'b0, i != 0);
      if (i % 2 == 1 && i < 7) begin
        frame.fields.mode = to;
        frame.fields.next_mode = to;
        frame.hdr_err = 1;
      end
      add_frame(frame);
    end
    add_loss();
    add_junk(LINE_W);
    run_stream("new mode in alternate headers", 100);
  endtask

  task automatic test_late_loss();
    mode_t  mode;
    frame_t frame;
    mode = make_mode(M_320, T_2);
    add_junk_to_offset(300, 1);
    for (int i = 0; i < 4; i++) begin
      frame = make_frame(mode.m_sel, mode, MFI_W'(60 + i), 1'b0, i != 0);
      if (i == 3) begin
        frame.late_loss = 1;
        frame.emit = 0;
      end
      add_frame(frame);
    end
    add_junk(2 * LINE_W);
    add_segment(M_320, T_2, 3, 8'd64, 1'b0);
    run_stream("loss after a frame start", 100);
  endtask

  typedef struct {
    hdr_fields_t       fields;
    int                errors;
    logic [CODE_W-1:0] received;
  } vector_t;

  vector_t vector_q        [$];
  int      decoder_checked;
  int      decoder_failed;

  // Up to three errors must decode to the sent fields, four must fail.
  always @(posedge clk) begin
    if (rst_n && check_out_valid) begin
      vector_t expected;
      expected = vector_q.pop_front();
      if (expected.errors <= 3) begin
        if (!check_ok || check_fields !== expected.fields || int'(check_errors) != expected.errors) begin
          $fatal(1, "decoder vector %0d with %0d errors", check_out_tag, expected.errors);
        end
      end else if (expected.errors == 4 && check_ok) begin
        $fatal(1, "decoder vector %0d passed with %0d errors", check_out_tag, expected.errors);
      end else if (check_ok) begin
        // Beyond four errors a pass must still be a codeword within distance three.
        logic [HDR_W-1:0] corrected;
        int distance;
        corrected = encode_header(check_fields);
        distance  = $countones(corrected[HDR_W-1:ALIGN_W] ^ expected.received);
        if (distance > 3 || distance != int'(check_errors)) begin
          $fatal(1, "decoder vector %0d miscorrected at distance %0d", check_out_tag, distance);
        end
      end else begin
        decoder_failed++;
      end
      decoder_checked++;
    end
  end

  task automatic test_decoder();
    logic [HDR_W-1:0] header;
    logic [HDR_W-1:0] flipped;
    vector_t vector;
    int flip;
    for (int n = 0; n < DECODER_VECTORS; n++) begin
      vector.fields = hdr_fields_t'({$urandom, $urandom});
      vector.fields.reserved = (n % 2 == 0) ? '0 : vector.fields.reserved;
      vector.errors = n % 7;
      header = encode_header(vector.fields);
      flipped = '0;
      for (int e = 0; e < vector.errors; e++) begin
        do flip = ALIGN_W + $urandom_range(CODE_W - 1); while (flipped[flip]);
        flipped[flip] = 1'b1;
      end
      @(negedge clk);
      check_valid = 1'b1;
      check_code = CODE_W'((header ^ flipped) >> ALIGN_W);
      vector.received = check_code;
      check_tag = n;
      vector_q.push_back(vector);
    end
    @(negedge clk);
    check_valid = 1'b0;
    repeat (10) @(posedge clk);
    if (decoder_checked != DECODER_VECTORS) $fatal(1, "decoder vectors lost");
    $display("header decoder: %0d vectors, %0d failed with four or more errors", decoder_checked,
             decoder_failed);
  endtask

  task automatic test_soft_reset();
    mode_t  mode;
    frame_t frame;
    // A reset can cut a header, so the decision timing is checked up to here.
    decision_checks = 1'b0;
    $display("header decisions on time: %0d", seen_decisions);
    for (int round = 0; round < 2; round++) begin
      mode = make_mode(round == 0 ? M_256 : M_448, random_t());
      add_junk_to_offset($urandom_range(LINE_W - 1), 1);
      for (int i = 0; i < 6; i++) begin
        frame = make_frame(mode.m_sel, mode, MFI_W'(30 + i), 1'b0, i != 0 && i != 3);
        frame.srst_inside = (i == 2);
        add_frame(frame);
      end
      add_loss();
      add_junk(LINE_W);
      run_stream($sformatf("soft reset m=%0d", mode_m(mode.m_sel)), round == 0 ? 100 : 75);
    end
  endtask

  // SD BUILD
  // A second deframer at SD parameters takes 640 soft samples per word. The header travels on
  // the sign bits, and every beat must carry the received samples unchanged.
  localparam int SD_FRAMES = 3;
  localparam int SD_BEATS = SD_N / BEAT_ROWS_MAX;
  localparam int SD_BEAT_SAMPLES = BEAT_W;

  logic                          sd_line_valid;
  logic     [  SD_RX_LINE_W-1:0] sd_line_data;
  logic                          sd_frame_start;
  logic     [    LINE_POS_W-1:0] sd_frame_pos;
  logic                          sd_sync;
  logic                          sd_loss;
  logic                          sd_len_update;
  m_sel_e                        sd_len_m_sel;
  logic                          sd_beat_valid;
  logic     [SD_SOFT_BEAT_W-1:0] sd_beat_data;
  rx_beat_t                      sd_beat;
  logic                          sd_beat_hdr_err;
  logic                          sd_hdr_decided;
  logic                          sd_hdr_err;
  logic                          sd_lom;
  logic                          sd_mode_change;
  mode_t                         sd_rx_mode;
  logic                          sd_rx_mode_valid;

  msn_rx_deframer #(
      .BUILD_SD(1'b1)
  ) u_dut_sd (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_srst         (1'b0),
      .i_data         (sd_line_data),
      .i_valid        (sd_line_valid),
      .i_frame_start  (sd_frame_start),
      .i_frame_pos    (sd_frame_pos),
      .i_sync         (sd_sync),
      .i_m_sel        (M_256),
      .i_loss         (sd_loss),
      .o_len_update   (sd_len_update),
      .o_len_m_sel    (sd_len_m_sel),
      .o_beat_valid   (sd_beat_valid),
      .o_beat_data    (sd_beat_data),
      .o_beat         (sd_beat),
      .o_beat_hdr_err (sd_beat_hdr_err),
      .o_hdr_decided  (sd_hdr_decided),
      .o_hdr_err      (sd_hdr_err),
      .o_lom          (sd_lom),
      .o_mode_change  (sd_mode_change),
      .o_rx_mode      (sd_rx_mode),
      .o_rx_mode_valid(sd_rx_mode_valid)
  );

  typedef struct {
    logic [SD_SOFT_BEAT_W-1:0] data;
    rx_beat_t                  beat;
    bit                        hdr_err;
  } sd_beat_exp_t;

  logic         [SD_SAMPLE_W-1:0] sd_line_q         [$];
  longint                         sd_sent;
  longint                         sd_start_q        [$];
  longint                         sd_loss_q         [$];
  sd_beat_exp_t                   sd_expect_q       [$];
  int                             sd_expect_hdr_err;
  int                             sd_seen_hdr_err;
  int                             sd_seen_beats;
  int                             sd_seen_frames;
  int                             sd_valid_percent;
  bit                             sd_driving;
  bit                             sd_sync_level;

  function automatic longint sd_stream_end();
    return sd_sent + longint'(sd_line_q.size());
  endfunction

  function automatic void sd_add_junk(int samples);
    for (int i = 0; i < samples; i++) sd_line_q.push_back(SD_SAMPLE_W'($urandom));
  endfunction

  // A frame whose header carries the given mode, with sign errors in header bits 64 to 127.
  // The expected sideband is what the receiver predicts or decodes for it.
  function automatic void sd_add_frame(
      mode_t hdr_mode, logic [MFI_W-1:0] hdr_mfi, bit chain_start, int hdr_errors,
      logic [MFI_W-1:0] expect_mfi, bit expect_chain_start, bit expect_linked, bit expect_hdr_err);
    hdr_fields_t fields;
    logic [HDR_W-1:0] header;
    logic [HDR_W-1:0] flipped;
    logic [SD_SAMPLE_W-1:0] sample;
    sd_beat_exp_t expected;
    int flip;

    sd_start_q.push_back(sd_stream_end());
    fields = '{
        reserved: '0,
        next_mode: hdr_mode,
        drain: '0,
        chain_start: chain_start,
        mode: hdr_mode,
        mfi: hdr_mfi
    };
    header = encode_header(fields);
    flipped = '0;
    for (int e = 0; e < hdr_errors; e++) begin
      do flip = ALIGN_W + $urandom_range(CODE_W - 1); while (flipped[flip]);
      flipped[flip] = 1'b1;
    end
    header ^= flipped;
    for (int i = 0; i < HDR_W; i++) begin
      sample = SD_SAMPLE_W'($urandom);
      sample[SD_SAMPLE_W-1] = header[i];
      sd_line_q.push_back(sample);
    end

    for (int b = 0; b < SD_BEATS; b++) begin
      for (int k = 0; k < SD_BEAT_SAMPLES; k++) begin
        sample = SD_SAMPLE_W'($urandom);
        expected.data[SD_SAMPLE_W*k+:SD_SAMPLE_W] = sample;
        sd_line_q.push_back(sample);
      end
      expected.hdr_err = expect_hdr_err;
      expected.beat = '{
          first: b == 0,
          last: b == SD_BEATS - 1,
          linked: expect_linked,
          chain_start: expect_chain_start,
          uncorrectable: 1'b0,
          mode: MODE_RESET_SD,
          mfi: expect_mfi,
          row: ROW_W'(b * BEAT_ROWS_MAX)
      };
      sd_expect_q.push_back(expected);
    end
    if (expect_hdr_err) sd_expect_hdr_err++;
  endfunction

  function automatic void sd_add_segment(int frames);
    logic [MFI_W-1:0] mfi;
    bit chain_start;
    mfi = MFI_W'($urandom);
    chain_start = 1'($urandom);
    for (int i = 0; i < frames; i++) begin
      sd_add_frame(MODE_RESET_SD, mfi + MFI_W'(i), chain_start && (i == 0), $urandom_range(3),
                   mfi + MFI_W'(i), chain_start && (i == 0), i != 0, 1'b0);
    end
    sd_loss_q.push_back(sd_stream_end());
    sd_add_junk(SD_LINE_SAMPLES + $urandom_range(SD_LINE_SAMPLES));
  endfunction

  // SD ALIGNER MODEL
  always @(negedge clk) begin
    sd_line_valid  = 1'b0;
    sd_frame_start = 1'b0;
    sd_loss        = 1'b0;
    if (sd_driving && sd_line_q.size() >= SD_LINE_SAMPLES && $urandom_range(
            99
        ) < sd_valid_percent) begin
      sd_line_valid = 1'b1;
      for (int k = 0; k < SD_LINE_SAMPLES; k++) begin
        sd_line_data[SD_SAMPLE_W*k+:SD_SAMPLE_W] = sd_line_q.pop_front();
      end
      if (sd_start_q.size() != 0 && sd_start_q[0] < sd_sent + SD_LINE_SAMPLES) begin
        sd_frame_start = 1'b1;
        sd_frame_pos   = LINE_POS_W'(sd_start_q[0] - sd_sent);
        sd_sync_level  = 1'b1;
        void'(sd_start_q.pop_front());
      end
      if (sd_loss_q.size() != 0 && sd_loss_q[0] < sd_sent + SD_LINE_SAMPLES) begin
        sd_loss = 1'b1;
        sd_sync_level = 1'b0;
        void'(sd_loss_q.pop_front());
      end
      sd_sent += SD_LINE_SAMPLES;
    end
    sd_sync = sd_sync_level;
  end

  // SD MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (sd_beat_valid) begin
        sd_beat_exp_t expected;
        if (sd_expect_q.size() == 0) $fatal(1, "sd: unexpected beat row %0d", sd_beat.row);
        expected = sd_expect_q.pop_front();
        if (sd_beat !== expected.beat) begin
          $fatal(1, "sd: beat sideband %p, expected %p", sd_beat, expected.beat);
        end
        if (sd_beat_hdr_err !== expected.hdr_err) $fatal(1, "sd: beat header error flag");
        if (sd_beat_data !== expected.data) begin
          for (int k = 0; k < SD_BEAT_SAMPLES; k++) begin
            if (sd_beat_data[SD_SAMPLE_W*k+:SD_SAMPLE_W] !== expected.data[SD_SAMPLE_W*k+:SD_SAMPLE_W])
            begin
              $fatal(1, "sd: sample %0d mfi %0d row %0d", k, sd_beat.mfi, sd_beat.row);
            end
          end
        end
        sd_seen_beats++;
        if (sd_beat.last) sd_seen_frames++;
      end
      if (sd_hdr_err) sd_seen_hdr_err++;
      if (sd_lom || sd_len_update || sd_mode_change) $fatal(1, "sd: unexpected tracker event");
      if (sd_rx_mode_valid && sd_rx_mode !== MODE_RESET_SD) $fatal(1, "sd: mode %p", sd_rx_mode);
    end
  end

  task automatic sd_run_stream(string name, int percent);
    sd_valid_percent = percent;
    sd_driving = 1'b1;
    while (sd_line_q.size() >= SD_LINE_SAMPLES) @(posedge clk);
    sd_driving = 1'b0;
    sd_line_q.delete();
    repeat (40) @(posedge clk);
    if (sd_expect_q.size() != 0) $fatal(1, "%s: %0d beats missing", name, sd_expect_q.size());
    if (sd_start_q.size() != 0 || sd_loss_q.size() != 0) $fatal(1, "%s: aligner events left", name);
    if (sd_seen_hdr_err != sd_expect_hdr_err) begin
      $fatal(1, "%s: %0d header errors, expected %0d", name, sd_seen_hdr_err, sd_expect_hdr_err);
    end
    $display("%s: %0d frames, %0d beats, %0d header errors", name, sd_seen_frames, sd_seen_beats,
             sd_seen_hdr_err);
    sd_seen_frames = 0;
    sd_seen_beats  = 0;
  endtask

  // Every segment locks at a random sample offset, with up to three sign errors per header.
  task automatic test_sd_lock();
    for (int round = 0; round < 8; round++) begin
      sd_add_junk($urandom_range(3 * SD_LINE_SAMPLES - 1));
      sd_add_segment(SD_FRAMES);
    end
    sd_run_stream("sd lock", 100);
    for (int round = 0; round < 4; round++) begin
      sd_add_junk($urandom_range(3 * SD_LINE_SAMPLES - 1));
      sd_add_segment(SD_FRAMES);
    end
    sd_run_stream("sd lock with gaps", 70);
  endtask

  // An HD mode, even at m = 256, is a header error in the SD build, and the frame keeps its
  // predicted place in the chain.
  task automatic test_sd_hd_header();
    mode_t hd_mode;
    hd_mode = '{t_sel: T_2, m_sel: M_256, code: CODE_HD};
    sd_add_junk($urandom_range(SD_LINE_SAMPLES - 1));
    sd_add_frame(MODE_RESET_SD, 8'd40, 1'b1, 0, 8'd40, 1'b1, 1'b0, 1'b0);
    sd_add_frame(hd_mode, 8'd41, 1'b0, 0, 8'd41, 1'b0, 1'b1, 1'b1);
    sd_add_frame(MODE_RESET_SD, 8'd42, 1'b0, 3, 8'd42, 1'b0, 1'b1, 1'b0);
    sd_loss_q.push_back(sd_stream_end());
    sd_add_junk(SD_LINE_SAMPLES);
    sd_run_stream("sd header with an HD mode", 100);
  endtask

  // WATCHDOG
  int cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    foreach (GOLDEN_FIELDS[i]) begin
      logic [HDR_W-1:0] header;
      header = encode_header(hdr_fields_t'(GOLDEN_FIELDS[i]));
      if (header[HDR_W-1:ALIGN_W] !== GOLDEN_CODES[i]) $fatal(1, "tb header encoder vector %0d", i);
    end

    rst_n = 1'b0;
    srst = 1'b0;
    check_valid = 1'b0;
    sync_level = 1'b0;
    driving = 1'b0;
    sent_bits = 0;
    line_data = '0;
    frame_pos = '0;
    m_sel = M_512;
    sd_sync_level = 1'b0;
    sd_driving = 1'b0;
    sd_sent = 0;
    sd_line_data = '0;
    sd_frame_pos = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_decoder();
    test_positions_256();
    test_positions_other();
    test_header_errors();
    test_lom();
    test_mode_without_drain();
    test_drain();
    test_lost_countdown();
    test_mode_without_countdown();
    test_late_loss();
    test_soft_reset();
    test_sd_lock();
    test_sd_hd_header();

    $display("TEST PASSED");
    $finish;
  end

endmodule
