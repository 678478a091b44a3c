// Beat pipeline that scrambles, maps and queues the frame beats.
module msn_frame_beat_pipe
  import msn_pkg::*;
#(
    parameter int INFO_W = 1964,
    parameter int WINDOW_WORDS = 3,
    parameter int QUEUE_DEPTH = 5
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_srst,
    input  logic                                             i_valid,
    input  tx_beat_t                                         i_beat,
    input  hdr_fields_t                                      i_fields,
    input  logic        [    WINDOW_WORDS-1:0][CLIENT_W-1:0] i_window,
    input  logic        [$clog2(CLIENT_W)-1:0]               i_offset,
    input  logic        [         SCR_LEN-1:0]               i_scr_state,
    output logic                                             o_beat_valid,
    input  logic                                             i_beat_ready,
    output logic        [          BEAT_W-1:0]               o_beat_data,
    output tx_beat_t                                         o_beat
);

  localparam int WORD_POS_W = $clog2(CLIENT_W);
  localparam int FINE_W = 5;
  localparam int SHIFT_W = INFO_W + (1 << FINE_W) - 1;
  localparam int WINDOW_BITS = WINDOW_WORDS * CLIENT_W;
  localparam int WINDOW_POS_W = $clog2(WINDOW_BITS);
  localparam int SHIFT_POS_W = $clog2(SHIFT_W);
  localparam int QUEUE_W = $bits(tx_beat_t) + BEAT_W;

  logic s1_valid_r;
  tx_beat_t s1_beat_r;
  logic [SHIFT_W-1:0] s1_shift_r;
  logic [SHIFT_W-1:0] s1_shift_nxt;
  logic [FINE_W-1:0] s1_fine_r;
  logic [FINE_W-1:0] s1_fine_nxt;
  logic [SCR_LEN-1:0] s1_scr_r;
  logic [SCR_LEN-1:0] s1_scr_nxt;
  logic s2_valid_r;
  tx_beat_t s2_beat_r;
  logic [INFO_W-1:0] s2_info_r;
  logic [INFO_W-1:0] s2_info_nxt;
  logic [BEAT_ROWS_MAX-1:0] s2_keep_r;
  logic [BEAT_ROWS_MAX-1:0] s2_keep_nxt;

  logic [HDR_W-1:0] header_bits;
  logic [WINDOW_BITS-1:0] window_bits;
  logic [WINDOW_POS_W-1:0] coarse_pos;
  logic [INFO_W-1:0] scr_seq;
  logic [BEAT_W-1:0] mapped;
  logic [QUEUE_W-1:0] queue_out;

  // STAGE 1: COARSE SHIFT OR HEADER
  msn_tx_hdr_encoder u_hdr_encoder (
      .i_fields(i_fields),
      .o_header(header_bits)
  );

  assign window_bits = i_window;
  assign coarse_pos  = WINDOW_POS_W'({i_offset[WORD_POS_W-1:FINE_W], {FINE_W{1'b0}}});

  // A header rides the shift path with zero offset and zero scrambler state.
  always_comb begin
    if (i_beat.header) begin
      s1_shift_nxt = SHIFT_W'(header_bits);
      s1_fine_nxt  = '0;
      s1_scr_nxt   = '0;
    end else begin
      s1_shift_nxt = window_bits[coarse_pos+:SHIFT_W];
      s1_fine_nxt  = i_offset[FINE_W-1:0];
      s1_scr_nxt   = i_scr_state;
    end
  end

  // STAGE 2: FINE SHIFT AND SCRAMBLE
  msn_tx_scrambler #(
      .SEQ_W(INFO_W)
  ) u_scrambler (
      .i_state(s1_scr_r),
      .o_seq  (scr_seq)
  );

  assign s2_info_nxt = s1_shift_r[SHIFT_POS_W'(s1_fine_r)+:INFO_W] ^ scr_seq;

  // SD rows past the last information row stay zero
  always_comb begin
    for (int k = 0; k < BEAT_ROWS_MAX; k++) begin
      s2_keep_nxt[k] = s1_beat_r.mode.code != CODE_SD
          || ({1'b0, s1_beat_r.row} + (ROW_W + 1)'(k)) < (ROW_W + 1)'(SD_K);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_beat_r  <= i_beat;
      s1_shift_r <= s1_shift_nxt;
      s1_fine_r  <= s1_fine_nxt;
      s1_scr_r   <= s1_scr_nxt;
    end
    if (s1_valid_r) begin
      s2_beat_r <= s1_beat_r;
      s2_info_r <= s2_info_nxt;
      s2_keep_r <= s2_keep_nxt;
    end
  end

  // STAGE 3: ROWS INTO THE QUEUE
  msn_frame_row_mapper #(
      .INFO_W(INFO_W)
  ) u_row_mapper (
      .i_info    (s2_info_r),
      .i_mode    (s2_beat_r.mode),
      .i_header  (s2_beat_r.header),
      .i_row_keep(s2_keep_r),
      .o_data    (mapped)
  );

  msn_frame_beat_queue #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_beat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(s2_valid_r),
      .i_data ({s2_beat_r, mapped}),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (queue_out)
  );

  assign {o_beat, o_beat_data} = queue_out;

  // ASSERTIONS
  if (FINE_W >= WORD_POS_W || SHIFT_W + CLIENT_W - (1 << FINE_W) > WINDOW_BITS) begin : g_shift_check
    $error("shift stages do not cover the window");
  end

endmodule
