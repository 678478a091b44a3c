// Cuts the information bits of a block into payload slot words and marks the data slots.
module msn_rx_egress_slots
  import msn_pkg::*;
#(
    parameter  bit  BUILD_SD = 1'b0,
    parameter  int  INFO_W   = 1964,
    parameter  type side_t   = logic,
    localparam int  WORDS    = 2       // slot words that can end in one beat
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,
    input logic i_valid,
    input logic [INFO_W-1:0] i_info,
    input mode_t i_mode,
    input logic i_first,
    input logic [SLOT_W-1:0] i_count,  // payload count, taken with the first beat
    input side_t i_side,
    output logic o_valid,
    output logic [WORDS-1:0] o_word_valid,
    output logic [WORDS-1:0] o_word_data,
    output logic [WORDS-1:0][CLIENT_W-1:0] o_word,
    output side_t o_side
);

  localparam int T_NUM = T_MAX - T_MIN + 1;
  localparam int NUM_MODES = BUILD_SD ? 1 : NUM_M * T_NUM;  // modes of the build
  localparam int INDEX_W = BUILD_SD ? 1 : $clog2(NUM_MODES);
  localparam code_e BUILD_CODE = BUILD_SD ? CODE_SD : CODE_HD;
  localparam int FILL_W = $clog2(CLIENT_W);  // bits of an unfinished slot carried to the next beat
  localparam int TOTAL_W = FILL_W + 2;
  localparam int COARSE_STEP_W = 6;
  localparam int COARSE_W = INFO_W + CLIENT_W - (1 << COARSE_STEP_W);
  localparam int FINE_W = INFO_W + CLIENT_W - 1;
  localparam int MERGED_W = (WORDS + 1) * CLIENT_W;
  localparam int FIRST_CONSUME = OH_W + CLIENT_W;

  // MODE CONSTANTS
  function automatic mode_t index_mode(int index);
    if (BUILD_SD) return MODE_RESET_SD;
    return '{t_sel: t_sel_e'(index % T_NUM), m_sel: m_sel_e'(index / T_NUM), code: CODE_HD};
  endfunction

  function automatic logic [NUM_MODES-1:0][TOTAL_W-1:0] beat_info_table();
    logic [NUM_MODES-1:0][TOTAL_W-1:0] sizes;
    for (int g = 0; g < NUM_MODES; g++) begin
      sizes[g] =
          TOTAL_W'(mode_rows_per_beat(index_mode(g).m_sel) * mode_info_per_row(index_mode(g)));
    end
    return sizes;
  endfunction

  function automatic logic [NUM_MODES-1:0][SLOT_W-1:0] slots_table();
    logic [NUM_MODES-1:0][SLOT_W-1:0] slots;
    for (int g = 0; g < NUM_MODES; g++) slots[g] = SLOT_W'(mode_slots(index_mode(g)));
    return slots;
  endfunction

  localparam logic [NUM_MODES-1:0][TOTAL_W-1:0] BEAT_INFO = beat_info_table();
  localparam logic [NUM_MODES-1:0][SLOT_W-1:0] SLOTS = slots_table();

  // SLOT BOUNDARIES AND COARSE SHIFT
  logic [INDEX_W-1:0] mode_index;

  if (BUILD_SD) begin : g_sd_index
    assign mode_index = '0;
  end else begin : g_hd_index
    assign mode_index = {i_mode.m_sel, 1'b0} + INDEX_W'(i_mode.m_sel) + INDEX_W'(i_mode.t_sel);
  end

  logic [ FILL_W-1:0] fill_r;
  logic [ FILL_W-1:0] fill_now;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] remainder;
  logic [        1:0] words;
  logic [ SLOT_W-1:0] slot_r;  // index of the next slot to end
  logic [ SLOT_W-1:0] slot_now;
  logic [ SLOT_W-1:0] slots_left;

  always_comb begin
    fill_now = i_first ? '0 : fill_r;
    slot_now = i_first ? '0 : slot_r;
    total = TOTAL_W'(fill_now) + BEAT_INFO[mode_index];
    if (i_first) begin
      words = 2'd1;
      remainder = total - TOTAL_W'(FIRST_CONSUME);
    end else if (total >= TOTAL_W'(WORDS * CLIENT_W)) begin
      words = 2'd2;
      remainder = total - TOTAL_W'(WORDS * CLIENT_W);
    end else if (total >= TOTAL_W'(CLIENT_W)) begin
      words = 2'd1;
      remainder = total - TOTAL_W'(CLIENT_W);
    end else begin
      words = 2'd0;
      remainder = total;
    end

    // The SD stuff bits and the parity rows after the last slot span more than a slot, so the
    // words past slot S are cut. The HD stuff is always shorter than a slot.
    slots_left = SLOTS[mode_index] - slot_now;
    if (BUILD_SD && (SLOT_W'(words) > slots_left)) words = slots_left[1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      fill_r <= '0;
      slot_r <= '0;
    end else if (i_valid) begin
      fill_r <= FILL_W'(remainder);
      slot_r <= slot_now + SLOT_W'(words);
    end
  end

  logic                      coarse_valid_r;
  logic                      coarse_first_r;
  logic  [              1:0] coarse_words_r;
  logic  [       SLOT_W-1:0] coarse_slot_r;
  logic  [       SLOT_W-1:0] coarse_slots_r;
  logic  [       SLOT_W-1:0] coarse_count_r;
  logic  [       SLOT_W-1:0] coarse_gap_r;
  logic  [COARSE_STEP_W-1:0] coarse_fine_shift_r;
  logic  [     COARSE_W-1:0] coarse_info_r;
  side_t                     coarse_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) coarse_valid_r <= 1'b0;
    else coarse_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      coarse_first_r <= i_first;
      coarse_words_r <= words;
      coarse_slot_r <= slot_now;
      coarse_slots_r <= SLOTS[mode_index];
      coarse_count_r <= i_count;
      coarse_gap_r <= SLOTS[mode_index] - i_count;
      coarse_fine_shift_r <= fill_now[COARSE_STEP_W-1:0];
      coarse_info_r <= COARSE_W'(i_info) << {fill_now[FILL_W-1:COARSE_STEP_W], COARSE_STEP_W'(0)};
      coarse_side_r <= i_side;
    end
  end

  // FINE SHIFT AND SIGMA-DELTA
  // Slot j carries data when floor((j+1)C/S) > floor(jC/S). With r = jC mod S that is
  // r >= S - C, so the compare and both residue updates run side by side.
  logic [SLOT_W-1:0] count_r;
  logic [SLOT_W-1:0] count_now;
  logic [SLOT_W-1:0] gap_r;  // S - C of the block
  logic [SLOT_W-1:0] gap_now;
  logic [SLOT_W-1:0] residue_r;
  logic [SLOT_W-1:0] residue_now;
  logic [SLOT_W-1:0] first_after;
  logic [SLOT_W-1:0] second_after;
  logic [ WORDS-1:0] data_slot;

  always_comb begin
    count_now = coarse_first_r ? coarse_count_r : count_r;
    gap_now = coarse_first_r ? coarse_gap_r : gap_r;
    residue_now = coarse_first_r ? '0 : residue_r;

    data_slot[0] = residue_now >= gap_now;
    first_after = data_slot[0] ? residue_now - gap_now : residue_now + count_now;

    data_slot[1] = first_after >= gap_now;
    second_after = data_slot[1] ? first_after - gap_now : first_after + count_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      count_r   <= '0;
      gap_r     <= '0;
      residue_r <= '0;
    end else if (coarse_valid_r) begin
      count_r <= count_now;
      gap_r   <= gap_now;
      unique case (coarse_words_r)
        2'd0: residue_r <= residue_now;
        2'd1: residue_r <= first_after;
        default: residue_r <= second_after;
      endcase
    end
  end

  logic               fine_valid_r;
  logic               fine_first_r;
  logic  [ WORDS-1:0] fine_word_valid_r;
  logic  [ WORDS-1:0] fine_word_data_r;
  logic  [FINE_W-1:0] fine_info_r;
  side_t              fine_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) fine_valid_r <= 1'b0;
    else fine_valid_r <= coarse_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (coarse_valid_r) begin
      fine_first_r      <= coarse_first_r;
      fine_word_valid_r <= {coarse_words_r == 2'd2, coarse_words_r != 2'd0};
      fine_word_data_r  <= data_slot;
      fine_info_r       <= FINE_W'(coarse_info_r) << coarse_fine_shift_r;
      fine_side_r       <= coarse_side_r;
    end
  end

  // MERGE WITH THE CARRIED SLOT BITS
  // The overhead is skipped at the first beat, and the stuff after the last slot is dropped.
  logic [MERGED_W-1:0] merged;
  logic [CLIENT_W-1:0] carry_r;
  logic [CLIENT_W-1:0] carry_nxt;
  logic [WORDS-1:0][CLIENT_W-1:0] word_nxt;

  always_comb begin
    merged = MERGED_W'(fine_info_r) | MERGED_W'(fine_first_r ? '0 : carry_r);
    if (fine_first_r) begin
      word_nxt[0] = merged[OH_W+:CLIENT_W];
      carry_nxt   = merged[FIRST_CONSUME+:CLIENT_W];
    end else begin
      word_nxt[0] = merged[0+:CLIENT_W];
      unique case (fine_word_valid_r)
        2'b11:   carry_nxt = merged[WORDS*CLIENT_W+:CLIENT_W];
        2'b01:   carry_nxt = merged[CLIENT_W+:CLIENT_W];
        default: carry_nxt = merged[0+:CLIENT_W];
      endcase
    end
    word_nxt[1] = merged[CLIENT_W+:CLIENT_W];
  end

  always_ff @(posedge i_clk) begin
    if (fine_valid_r) carry_r <= carry_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_valid      <= 1'b0;
      o_word_valid <= '0;
    end else begin
      o_valid      <= fine_valid_r;
      o_word_valid <= fine_valid_r ? fine_word_valid_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_valid_r) begin
      o_word_data <= fine_word_data_r;
      o_word      <= word_nxt;
      o_side      <= fine_side_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_build_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_valid |-> mode_valid(
      i_mode
  ) && i_mode.code == BUILD_CODE);

  a_beat_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid |-> total < TOTAL_W'(MERGED_W));

  a_carry_below_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid |-> remainder < TOTAL_W'(CLIENT_W));

  a_first_beat_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid && i_first |-> total >= TOTAL_W'(FIRST_CONSUME));

  a_slot_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   coarse_valid_r |-> coarse_slot_r + SLOT_W'(coarse_words_r) <= coarse_slots_r);

  a_count_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   coarse_valid_r && coarse_first_r |-> coarse_count_r <= coarse_slots_r);
`endif

endmodule
