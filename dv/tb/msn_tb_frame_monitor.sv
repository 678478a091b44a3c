// Frame tracker and header checker on the transmit line stream.
module msn_tb_frame_monitor
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [HD_LINE_W-1:0] i_data,
    input logic                 i_valid,
    input logic                 i_ready
);

  localparam int PAIR_W = 2 * HD_LINE_W;
  localparam longint PAIR_BITS = longint'(PAIR_W);
  localparam longint HEAD_BITS = longint'(FRAME_HEAD_W);

  // STATE
  logic [PAIR_W-1:0] window = '0;  // previous word in the low half
  longint segment_bits = 0;
  longint frame_start = 0;
  int segment = 0;
  int segment_frames = 0;
  frame_info_t last_frame;
  bit have_last = 1'b0;
  longint cycle = 0;

  // published with nonblocking updates, so other models sample them race-free
  longint stream_bits = 0;
  longint next_frame_start = 0;

  // RESULTS
  frame_info_t frames[$];
  int normal_frames[64];  // frames without drain, by mode
  int frames_total = 0;
  int segment_first = 0;  // index in frames of the segment's first frame
  longint word_edge[$];  // edge at which each word of the segment moved

  logic [INFO_SEEN_W-1:0] scrambler = scrambler_prefix();

  initial begin
    foreach (normal_frames[i]) normal_frames[i] = 0;
  end

  bit restart_request = 1'b0;
  int restart_segment = 0;

  // CONTROL
  // Called while the transmit path is held in reset, so no word moves meanwhile.
  task automatic restart(int new_segment);
    restart_segment = new_segment;
    restart_request = 1'b1;
    segment_frames  = 0;
    have_last       = 1'b0;
  endtask

  function automatic int frames_in_mode(mode_t mode);
    return normal_frames[mode_index(mode)];
  endfunction

  function automatic longint start_word_edge(longint start_bit);
    int word;
    word = int'(start_bit / LINE_BITS);
    return (word < word_edge.size()) ? word_edge[word] : -1;
  endfunction

  // Frames of the segment whose first bit moved before the given edge, including a frame whose
  // header has only partly moved.
  function automatic int started_before(longint limit);
    int started;
    started = 0;
    for (int i = segment_first; i < frames.size(); i++) begin
      if (frames[i].start_edge < limit) started++;
    end
    if (frame_start < segment_bits && start_word_edge(frame_start) < limit) started++;
    return started;
  endfunction

  // FRAME CHECKS
  task automatic check_frame(logic [FRAME_HEAD_W-1:0] head);
    frame_info_t                   frame;
    hdr_fields_t                   fields;
    logic        [INFO_SEEN_W-1:0] info;
    overhead_t                     overhead;
    string                         where;

    where = $sformatf("segment %0d frame %0d (line bit %0d)", segment, segment_frames, frame_start);

    if (head[ALIGN_W-1:0] !== ALIGN_WORD)
      $fatal(1, "%s: alignment word %h", where, head[ALIGN_W-1:0]);
    fields = hdr_fields_t'(head[HDR_W-1-HDR_BCH_PAR_W-1:ALIGN_W]);
    if (head[HDR_W-2:HDR_W-1-HDR_BCH_PAR_W] !== header_parity_bits(head[ALIGN_W+:HDR_FIELD_W]))
      $fatal(1, "%s: header BCH parity", where);
    if (^head[HDR_W-1:ALIGN_W] !== 1'b0) $fatal(1, "%s: header even parity", where);
    if (fields.reserved != 0) $fatal(1, "%s: reserved header bits %h", where, fields.reserved);
    if (fields.mode.code != CODE_HD || !mode_valid(fields.mode))
      $fatal(1, "%s: mode %h is not an HD mode", where, fields.mode);

    info                = head[HDR_W+:INFO_SEEN_W] ^ scrambler;
    overhead            = overhead_t'({{(OH_W - INFO_SEEN_W) {1'b0}}, info});

    frame.segment       = segment;
    frame.index         = segment_frames;
    frame.start_bit     = frame_start;
    frame.cycle         = cycle;
    frame.start_edge    = start_word_edge(frame_start);
    frame.mfi           = fields.mfi;
    frame.mode          = fields.mode;
    frame.chain_start   = fields.chain_start;
    frame.drain         = fields.drain;
    frame.next_mode     = fields.next_mode;
    frame.count         = int'(overhead.count);
    frame.prbs          = overhead.config_echo[6];
    frame.echo_mode     = overhead.config_echo[5:0];
    frame.user          = overhead.user;
    frame.remote_defect = overhead.remote_defect;

    // overhead
    if (overhead.count_copy1 != overhead.count || overhead.count_copy2 != overhead.count)
      $fatal(
          1,
          "%s: payload count copies %0d %0d %0d",
          where,
          overhead.count,
          overhead.count_copy1,
          overhead.count_copy2
      );
    if (frame.count > count_limit(frame.mode))
      $fatal(1, "%s: payload count %0d above %0d", where, frame.count, count_limit(frame.mode));
    if (overhead.alarm_reserved != 0 || overhead.config_echo[7])
      $fatal(1, "%s: reserved overhead bits set", where);
    if (frame.drain != 0 && frame.count != 0)
      $fatal(1, "%s: drain frame carries %0d words", where, frame.count);
    if (frame.drain == 0 && frame.prbs && frame.count != int'(mode_count_max(frame.mode)))
      $fatal(1, "%s: PRBS frame carries %0d slots", where, frame.count);
    if (frame.drain == 0 && frame.echo_mode != frame.mode)
      $fatal(1, "%s: config echo mode %h", where, frame.echo_mode);

    // chain, index and drain sequence
    if (!have_last) begin
      if (frame.mfi != 0 || !frame.chain_start || frame.drain != 0)
        $fatal(
            1,
            "%s: first frame after reset has mfi %0d chain_start %0d drain %0d",
            where,
            frame.mfi,
            frame.chain_start,
            frame.drain
        );
    end else begin
      if (frame.mfi != last_frame.mfi + 8'd1)
        $fatal(1, "%s: mfi %0d after %0d", where, frame.mfi, last_frame.mfi);
      if (last_frame.drain > 1) begin
        if (frame.drain != last_frame.drain - 4'd1 || frame.mode != last_frame.mode ||
            frame.next_mode != last_frame.next_mode || frame.chain_start)
          $fatal(1, "%s: broken drain countdown", where);
      end else if (last_frame.drain == 1) begin
        if (frame.mode != last_frame.next_mode || !frame.chain_start || frame.drain != 0)
          $fatal(
              1,
              "%s: first frame after a drain has mode %h chain_start %0d drain %0d",
              where,
              frame.mode,
              frame.chain_start,
              frame.drain
          );
      end else begin
        if (frame.mode != last_frame.mode || frame.chain_start)
          $fatal(1, "%s: mode or chain changed without a drain", where);
        if (frame.drain != 0 &&
            (frame.drain != DRAIN_W'(DRAIN_FRAMES) || frame.next_mode == frame.mode))
          $fatal(1, "%s: drain starts at %0d toward mode %h", where, frame.drain, frame.next_mode);
      end
    end
    if (frame.drain == 0 && frame.next_mode != frame.mode)
      $fatal(1, "%s: next_mode %h in a normal frame", where, frame.next_mode);

    frames.push_back(frame);
    if (frame.drain == 0) normal_frames[mode_index(frame.mode)]++;
    last_frame = frame;
    have_last  = 1'b1;
    segment_frames++;
    frames_total++;
  endtask

  // STREAM TRACKING
  always @(posedge i_clk) begin
    longint base;
    cycle++;
    if (restart_request) begin
      window          = '0;
      segment_bits    = 0;
      frame_start     = 0;
      segment         = restart_segment;
      segment_first   = frames.size();
      restart_request = 1'b0;
      word_edge.delete();
    end
    if (i_valid && i_ready && i_rst_n) begin
      window = {i_data, window[PAIR_W-1:HD_LINE_W]};
      segment_bits += LINE_BITS;
      word_edge.push_back(cycle);
      base = segment_bits - PAIR_BITS;
      while (frame_start + HEAD_BITS <= segment_bits) begin
        if (frame_start < base) $fatal(1, "frame monitor lost the frame start");
        check_frame(window[int'(frame_start-base)+:FRAME_HEAD_W]);
        frame_start += frame_bits(last_frame.mode);
      end
    end
    stream_bits      <= segment_bits;
    next_frame_start <= frame_start;
  end

endmodule
