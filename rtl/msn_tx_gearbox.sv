// Transmit gearbox, packs header and block beats back to back into line words.
module msn_tx_gearbox
  import msn_pkg::*;
#(
    parameter int LINE_W = HD_LINE_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_srst,
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic     [BEAT_W-1:0] i_beat_data,
    // Only the header flag and the m select set the beat length.
    // verilator lint_off UNUSEDSIGNAL
    input  tx_beat_t              i_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic     [LINE_W-1:0] o_line_data,
    output logic                  o_line_valid,
    input  logic                  i_line_ready,
    output logic                  o_underrun
);

  // A beat touches at most SPAN words. The four words beyond that cover the cycles from accept
  // to the output register, so a full upstream keeps the line busy through a header beat.
  localparam int SPAN = (BEAT_W + 2 * LINE_W - 2) / LINE_W;
  localparam int WORDS = SPAN + 4;
  localparam int OFFSET_W = $clog2(LINE_W);
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int COUNT_W = $clog2(WORDS + 1);
  localparam int CARRY_W = $clog2(SPAN);
  localparam int FINE_W = 4;  // offset bits shifted at accept
  localparam int MID_W = 4;  // offset bits shifted in stage 1
  localparam int COARSE_W = OFFSET_W - FINE_W - MID_W;  // offset bits shifted in stage 2
  localparam int STAGE1_W = BEAT_W + (1 << FINE_W) - 1;
  localparam int STAGE2_W = BEAT_W + (1 << (FINE_W + MID_W)) - 1;
  localparam int LAND_W = SPAN * LINE_W;

  localparam int LENGTHS = NUM_M + 1;  // one beat length per m, then the header
  localparam int LENGTH_SEL_W = $clog2(LENGTHS);

  function automatic int beat_length(int index);
    if (index == NUM_M) return HDR_W;
    return mode_beat_bits(m_sel_e'(index));
  endfunction

  function automatic logic [LENGTHS-1:0][BEAT_W-1:0] length_masks();
    logic [LENGTHS-1:0][BEAT_W-1:0] masks;
    for (int y = 0; y < LENGTHS; y++) begin
      for (int b = 0; b < BEAT_W; b++) masks[y][b] = b < beat_length(y);
    end
    return masks;
  endfunction

  // Each length is whole words plus a rest below one word.
  function automatic logic [LENGTHS-1:0][CARRY_W-1:0] length_words();
    logic [LENGTHS-1:0][CARRY_W-1:0] words;
    for (int y = 0; y < LENGTHS; y++) words[y] = CARRY_W'(beat_length(y) / LINE_W);
    return words;
  endfunction

  function automatic logic [LENGTHS-1:0][OFFSET_W-1:0] length_rests();
    logic [LENGTHS-1:0][OFFSET_W-1:0] rests;
    for (int y = 0; y < LENGTHS; y++) rests[y] = OFFSET_W'(beat_length(y) % LINE_W);
    return rests;
  endfunction

  function automatic logic [WORD_IDX_W-1:0] word_add(logic [WORD_IDX_W-1:0] word, int distance);
    int sum;
    sum = int'(word) + distance;
    if (sum >= WORDS) sum = sum - WORDS;
    return WORD_IDX_W'(sum);
  endfunction

  localparam logic [LENGTHS-1:0][BEAT_W-1:0] LENGTH_MASK = length_masks();
  localparam logic [LENGTHS-1:0][CARRY_W-1:0] LENGTH_WORDS = length_words();
  localparam logic [LENGTHS-1:0][OFFSET_W-1:0] LENGTH_REST = length_rests();

  logic reset_now;
  assign reset_now = !i_rst_n || i_srst;

  // ACCEPT
  logic [     COUNT_W-1:0]                 pending_r;  // words from the read word to the write word
  logic                                    accept;
  logic [LENGTH_SEL_W-1:0]                 length_sel;
  logic [     LENGTHS-1:0][   CARRY_W-1:0] carry_by_length;
  logic [     LENGTHS-1:0][  OFFSET_W-1:0] offset_by_length;
  logic [     CARRY_W-1:0]                 carry;
  logic [    OFFSET_W-1:0]                 offset_nxt;
  logic [    OFFSET_W-1:0]                 offset_r;
  logic [        SPAN-1:0][WORD_IDX_W-1:0] word_by_carry;
  logic [  WORD_IDX_W-1:0]                 write_word_r;

  assign o_beat_ready = !reset_now && pending_r <= COUNT_W'(WORDS - SPAN);
  assign accept = i_beat_valid && o_beat_ready;

  always_comb begin
    if (i_beat.header) length_sel = LENGTH_SEL_W'(NUM_M);
    else if (i_beat.mode.m_sel > M_512) length_sel = LENGTH_SEL_W'(M_512);
    else length_sel = LENGTH_SEL_W'(i_beat.mode.m_sel);
  end

  // Words completed by the beat and the offset of its end, for every length at once. Each
  // length needs one compare against a constant, which keeps the adder out of the carry path.
  always_comb begin
    for (int y = 0; y < LENGTHS; y++) begin
      if (offset_r >= OFFSET_W'(LINE_W - int'(LENGTH_REST[y]))) begin
        carry_by_length[y]  = LENGTH_WORDS[y] + CARRY_W'(1);
        offset_by_length[y] = offset_r - OFFSET_W'(LINE_W - int'(LENGTH_REST[y]));
      end else begin
        carry_by_length[y]  = LENGTH_WORDS[y];
        offset_by_length[y] = offset_r + LENGTH_REST[y];
      end
    end
    carry      = carry_by_length[length_sel];
    offset_nxt = offset_by_length[length_sel];
  end

  always_comb begin
    for (int n = 0; n < SPAN; n++) word_by_carry[n] = word_add(write_word_r, n);
  end

  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      offset_r     <= '0;
      write_word_r <= '0;
    end else if (accept) begin
      offset_r     <= offset_nxt;
      write_word_r <= word_by_carry[carry];
    end
  end

  // SHIFT PIPELINE
  logic                     s1_valid_r;
  logic                     s2_valid_r;
  logic [     STAGE1_W-1:0] s1_data_r;
  logic [     STAGE2_W-1:0] s2_data_r;
  logic [OFFSET_W-1:FINE_W] s1_offset_r;
  logic [     COARSE_W-1:0] s2_coarse_r;
  logic [   WORD_IDX_W-1:0] s1_word_r;
  logic [   WORD_IDX_W-1:0] s2_word_r;
  logic [      CARRY_W-1:0] s1_carry_r;
  logic [      CARRY_W-1:0] s2_carry_r;
  logic [       LAND_W-1:0] window;

  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r   <= STAGE1_W'(i_beat_data & LENGTH_MASK[length_sel]) << offset_r[FINE_W-1:0];
    s1_offset_r <= offset_r[OFFSET_W-1:FINE_W];
    s1_word_r   <= write_word_r;
    s1_carry_r  <= carry;
    s2_data_r   <= STAGE2_W'(s1_data_r) << {s1_offset_r[FINE_W+MID_W-1:FINE_W], FINE_W'(0)};
    s2_coarse_r <= s1_offset_r[OFFSET_W-1:FINE_W+MID_W];
    s2_word_r   <= s1_word_r;
    s2_carry_r  <= s1_carry_r;
  end

  assign window = LAND_W'(s2_data_r) << {s2_coarse_r, (FINE_W + MID_W)'(0)};

  // WORD STORE
  // Words are cleared as they are read, so a landing beat only ORs its bits in. Bits past the
  // beat length were masked at accept and leave the neighbouring beats untouched.
  logic [   COUNT_W-1:0]             ready_words_r;  // complete words not yet read
  logic [WORD_IDX_W-1:0]             read_word_r;
  logic                              read;
  logic [     WORDS-1:0][LINE_W-1:0] store_nxt;
  logic [     WORDS-1:0][LINE_W-1:0] store_r;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      store_nxt[w] = (read && read_word_r == WORD_IDX_W'(w)) ? '0 : store_r[w];
      for (int n = 0; n < SPAN; n++) begin
        if (s2_valid_r && word_add(s2_word_r, n) == WORD_IDX_W'(w)) begin
          store_nxt[w] = store_nxt[w] | window[n*LINE_W+:LINE_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WORDS; w++) begin
      if (reset_now) store_r[w] <= '0;
      else store_r[w] <= store_nxt[w];
    end
  end

  // OUTPUT WORD
  logic              out_valid_r;
  logic [LINE_W-1:0] out_data_r;
  logic              started_r;

  assign read = ready_words_r != '0 && (!out_valid_r || i_line_ready);

  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      out_valid_r <= 1'b0;
      started_r   <= 1'b0;
    end else begin
      if (read) out_valid_r <= 1'b1;
      else if (i_line_ready) out_valid_r <= 1'b0;
      if (out_valid_r && i_line_ready) started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) out_data_r <= store_r[read_word_r];
  end

  assign o_line_data  = out_data_r;
  assign o_line_valid = out_valid_r;
  assign o_underrun   = i_line_ready && !out_valid_r && started_r;

  // OCCUPANCY
  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      read_word_r   <= '0;
      pending_r     <= '0;
      ready_words_r <= '0;
    end else begin
      if (read) read_word_r <= word_add(read_word_r, 1);
      pending_r <= pending_r + (accept ? COUNT_W'(carry) : '0) - COUNT_W'(read);
      ready_words_r <= ready_words_r + (s2_valid_r ? COUNT_W'(s2_carry_r) : '0) - COUNT_W'(read);
    end
  end

  // ASSERTIONS
  if (COARSE_W < 1 || LAND_W < BEAT_W + LINE_W - 1) begin : g_size_check
    $error("line width does not suit the shift split");
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_output_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    o_line_valid && !i_line_ready |=> o_line_valid && $stable(o_line_data))
  else $error("line word changed while not taken");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    i_beat_valid && !o_beat_ready
    |=> i_beat_valid && $stable(i_beat_data) && $stable(i_beat))
  else $error("input beat changed while stalled");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (reset_now)
    pending_r < COUNT_W'(WORDS) && ready_words_r <= pending_r)
  else $error("word store overflow");

  a_beat_mode :
  assert property (@(posedge i_clk) disable iff (reset_now)
    i_beat_valid && !i_beat.header |-> i_beat.mode.m_sel <= M_512)
  else $error("block beat with an invalid m");
  // verilog_format: on
`endif

endmodule
