// Output buffer of the SD decoder with a fixed output time.
module msn_sd_dec_output
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n, // includes the RX soft reset

    // CLAIM
    input logic           i_claim_valid,
    input sd_block_info_t i_claim_info,
    input sd_timer_t      i_claim_age,

    // HARD BITS, with the engine input of the last half-iteration
    input logic          i_hard_valid,  // a cycle ahead of i_hard
    input sd_band_t      i_hard_band,
    input sd_band_bits_t i_hard,

    // DECISIONS, with the engine output of the last half-iteration
    input logic          i_decision_valid,  // a cycle ahead of i_decision
    input sd_band_t      i_decision_band,
    input sd_band_bits_t i_decision,

    // DECODED BLOCKS
    output logic                     o_beat_valid,
    output logic     [   BEAT_W-1:0] o_beat_data,
    output rx_beat_t                 o_beat,
    output logic                     o_beat_hdr_err,
    output logic     [LATENCY_W-1:0] o_beat_stamp,
    output logic     [CNT_ADD_W-1:0] o_corr_ones,
    output logic     [CNT_ADD_W-1:0] o_corr_zeros
);

  localparam int OUT_SLOT_W = $clog2(SD_OUT_SLOTS);
  localparam int GROUP_W = 32;
  localparam int GROUPS = BEAT_W / GROUP_W;
  localparam int GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int PARTS = 8;
  localparam int PART_GROUPS = GROUPS / PARTS;
  localparam int PART_COUNT_W = $clog2(PART_GROUPS * GROUP_W + 1);
  localparam int BEAT_COUNT_W = $clog2(BEAT_W + 1);
  localparam int MACRO_GROUPS = 4;
  localparam int GROUP_ENGINES = SD_ENGINES / MACRO_GROUPS;
  localparam int MACRO_GROUP_BITS = GROUP_ENGINES * SD_N;  // 16 macros
  localparam sd_timer_t TIMER_MAX = '1;
  localparam sd_timer_t START_AGE = sd_timer_t'(SD_OUT_AGE - SD_OUT_PIPE);
  localparam sd_timer_t START_PHASE = sd_timer_t'(SD_OUT_READY - SD_OUT_PIPE);
  localparam sd_timer_t CLAIM_PHASE = sd_timer_t'(SD_FINAL_PHASE + 1);

  typedef logic [OUT_SLOT_W-1:0] slot_t;
  typedef logic [SD_OUT_ADDR_W-1:0] out_addr_t;

  function automatic sd_timer_t timer_step(sd_timer_t value);
    return (value == TIMER_MAX) ? value : value + 1'b1;
  endfunction

  function automatic out_addr_t out_addr(slot_t slot, sd_band_t band);
    return {slot, band};
  endfunction

  // SLOTS
  // A slot is claimed by the last half-iteration of a block and freed when its last beat is read.
  logic           [SD_OUT_SLOTS-1:0] used_r;
  logic           [SD_OUT_SLOTS-1:0] checked_r;
  logic           [SD_OUT_SLOTS-1:0] bad_r;
  sd_block_info_t [SD_OUT_SLOTS-1:0] info_r;
  sd_timer_t      [SD_OUT_SLOTS-1:0] age_r;
  sd_timer_t      [SD_OUT_SLOTS-1:0] phase_r;  // cycles since the tick of the block's second period
  slot_t                             write_slot_r;  // next slot to claim
  slot_t                             write_slot_nxt;
  slot_t                             hard_slot;  // slot claimed last, written by the engines
  slot_t                             read_slot_r;
  slot_t                             read_slot_nxt;
  logic                              check_done;
  logic                              check_bad;
  logic                              start;
  logic                              reading_r;
  logic                              reading_nxt;
  sd_beat_idx_t                      read_beat_r;
  sd_beat_idx_t                      read_beat_nxt;
  logic                              read_last;

  assign hard_slot = write_slot_r - 1'b1;
  assign read_last = reading_r && read_beat_r == sd_beat_idx_t'(SD_BEATS - 1);
  assign write_slot_nxt = i_claim_valid ? write_slot_r + 1'b1 : write_slot_r;
  assign read_slot_nxt = read_last ? read_slot_r + 1'b1 : read_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      checked_r    <= '0;
      write_slot_r <= '0;
      read_slot_r  <= '0;
    end else begin
      if (i_claim_valid) begin
        used_r[write_slot_r]    <= 1'b1;
        checked_r[write_slot_r] <= i_claim_info.overrun;
        bad_r[write_slot_r]     <= i_claim_info.overrun;
      end
      if (check_done) begin
        checked_r[hard_slot] <= 1'b1;
        bad_r[hard_slot]     <= check_bad;
      end
      if (read_last) used_r[read_slot_r] <= 1'b0;
      read_slot_r  <= read_slot_nxt;
      write_slot_r <= write_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SD_OUT_SLOTS; s++) begin
      if (i_claim_valid && write_slot_r == slot_t'(s)) begin
        info_r[s]  <= i_claim_info;
        age_r[s]   <= timer_step(i_claim_age);
        phase_r[s] <= timer_step(CLAIM_PHASE);
      end else begin
        age_r[s]   <= timer_step(age_r[s]);
        phase_r[s] <= timer_step(phase_r[s]);
      end
    end
  end

  // CHECK
  logic     decision_valid_r;
  sd_band_t decision_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_valid_r <= 1'b0;
    end else begin
      decision_valid_r <= i_decision_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    decision_band_r <= i_decision_band;
  end

  msn_sd_dec_check u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (decision_valid_r),
      .i_band    (decision_band_r),
      .i_decision(i_decision),
      .o_done    (check_done),
      .o_bad     (check_bad)
  );

  // OUTPUT TIME
  assign start = !reading_r && used_r[read_slot_r] && checked_r[read_slot_r]
      && age_r[read_slot_r] >= START_AGE && phase_r[read_slot_r] >= START_PHASE;

  always_comb begin
    reading_nxt   = reading_r;
    read_beat_nxt = read_beat_r;
    if (start) begin
      reading_nxt   = 1'b1;
      read_beat_nxt = '0;
    end else if (reading_r) begin
      reading_nxt   = !read_last;
      read_beat_nxt = read_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r   <= 1'b0;
      read_beat_r <= '0;
    end else begin
      reading_r   <= reading_nxt;
      read_beat_r <= read_beat_nxt;
    end
  end

  // BUFFERS
  // Each plane is four groups of four engines, 16 macros each, with their own control registers.
  // The controls are their values of the next cycle, and the hard slot of the next cycle is the
  // next write slot minus one.
  out_addr_t     read_addr_nxt;
  slot_t         hard_slot_nxt;
  sd_band_bits_t read_decision;
  sd_band_bits_t read_hard;

  assign read_addr_nxt = out_addr(read_slot_nxt, sd_band_t'(read_beat_nxt >> 1));
  assign hard_slot_nxt = write_slot_nxt - 1'b1;

  for (genvar g = 0; g < MACRO_GROUPS; g++) begin : g_macro_group
    msn_sd_ram_group #(
        .DEPTH(SD_OUT_DEPTH),
        .WIDTH(MACRO_GROUP_BITS)
    ) u_decision (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (i_decision_valid),
        .i_wr_addr(out_addr(hard_slot_nxt, i_decision_band)),
        .i_rd_en  (reading_nxt),
        .i_rd_addr(read_addr_nxt),
        .i_wr_data(i_decision[g*GROUP_ENGINES+:GROUP_ENGINES]),
        .o_rd_data(read_decision[g*GROUP_ENGINES+:GROUP_ENGINES])
    );

    msn_sd_ram_group #(
        .DEPTH(SD_OUT_DEPTH),
        .WIDTH(MACRO_GROUP_BITS)
    ) u_hard (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (i_hard_valid),
        .i_wr_addr(out_addr(hard_slot_nxt, i_hard_band)),
        .i_rd_en  (reading_nxt),
        .i_rd_addr(read_addr_nxt),
        .i_wr_data(i_hard[g*GROUP_ENGINES+:GROUP_ENGINES]),
        .o_rd_data(read_hard[g*GROUP_ENGINES+:GROUP_ENGINES])
    );
  end

  // BEAT PIPELINE
  typedef struct packed {
    logic         valid;
    logic         pass;   // block passed on undecoded, its hard bits leave
    sd_beat_idx_t beat;
    slot_t        slot;
  } beat_tag_t;

  localparam int TAGS = SD_OUT_PIPE - 2;

  beat_tag_t [TAGS:1] tag_r;
  beat_tag_t          tag_nxt;

  assign tag_nxt = '{
          valid: reading_r,
          pass: info_r[read_slot_r].overrun,
          beat: read_beat_r,
          slot: read_slot_r
      };

  always_ff @(posedge i_clk) begin
    tag_r[1] <= tag_nxt;
    for (int s = 2; s <= TAGS; s++) tag_r[s] <= tag_r[s-1];
    if (!i_rst_n) begin
      for (int s = 1; s <= TAGS; s++) tag_r[s].valid <= 1'b0;
    end
  end

  // STAGE 2: HALF SELECT AND GROUP COUNTS
  logic [BEAT_W-1:0] beat_decision;
  logic [BEAT_W-1:0] beat_hard;
  logic [BEAT_W-1:0] data2_r;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] ones2_r;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] zeros2_r;

  always_comb begin
    beat_decision = tag_r[1].beat[0] ? read_decision[SD_ENGINES-1:SD_ROWS]
                                     : read_decision[SD_ROWS-1:0];
    beat_hard = tag_r[1].beat[0] ? read_hard[SD_ENGINES-1:SD_ROWS] : read_hard[SD_ROWS-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (tag_r[1].valid) begin
      data2_r <= tag_r[1].pass ? beat_hard : beat_decision;
      for (int g = 0; g < GROUPS; g++) begin
        ones2_r[g]  <= '0;
        zeros2_r[g] <= '0;
        if (!tag_r[1].pass) begin
          ones2_r[g] <= GROUP_COUNT_W'($countones(
              beat_hard[g*GROUP_W+:GROUP_W] & ~beat_decision[g*GROUP_W+:GROUP_W]
          ));
          zeros2_r[g] <= GROUP_COUNT_W'($countones(
              ~beat_hard[g*GROUP_W+:GROUP_W] & beat_decision[g*GROUP_W+:GROUP_W]
          ));
        end
      end
    end
  end

  // STAGE 3: PART SUMS
  logic [BEAT_W-1:0] data3_r;
  logic [PARTS-1:0][PART_COUNT_W-1:0] ones3_r;
  logic [PARTS-1:0][PART_COUNT_W-1:0] zeros3_r;
  logic [PARTS-1:0][PART_COUNT_W-1:0] ones3_nxt;
  logic [PARTS-1:0][PART_COUNT_W-1:0] zeros3_nxt;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      ones3_nxt[p]  = '0;
      zeros3_nxt[p] = '0;
      for (int g = 0; g < PART_GROUPS; g++) begin
        ones3_nxt[p] += PART_COUNT_W'(ones2_r[p*PART_GROUPS+g]);
        zeros3_nxt[p] += PART_COUNT_W'(zeros2_r[p*PART_GROUPS+g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_r[2].valid) begin
      data3_r  <= data2_r;
      ones3_r  <= ones3_nxt;
      zeros3_r <= zeros3_nxt;
    end
  end

  // STAGE 4: BEAT
  logic           [BEAT_COUNT_W-1:0] ones_nxt;
  logic           [BEAT_COUNT_W-1:0] zeros_nxt;
  logic           [BEAT_COUNT_W-1:0] ones_r;
  logic           [BEAT_COUNT_W-1:0] zeros_r;
  // The overrun flag has already chosen the data.
  // verilator lint_off UNUSEDSIGNAL
  sd_block_info_t                    out_info;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    ones_nxt  = '0;
    zeros_nxt = '0;
    for (int p = 0; p < PARTS; p++) begin
      ones_nxt += BEAT_COUNT_W'(ones3_r[p]);
      zeros_nxt += BEAT_COUNT_W'(zeros3_r[p]);
    end
  end

  assign out_info = info_r[tag_r[3].slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
    end else begin
      o_beat_valid <= tag_r[3].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_r[3].valid) begin
      o_beat_data          <= data3_r;
      o_beat               <= out_info.beat;
      o_beat.first         <= tag_r[3].beat == '0;
      o_beat.last          <= tag_r[3].beat == sd_beat_idx_t'(SD_BEATS - 1);
      o_beat.uncorrectable <= bad_r[tag_r[3].slot];
      o_beat.row           <= ROW_W'({tag_r[3].beat, 3'b000});
      o_beat_hdr_err       <= out_info.hdr_err;
      o_beat_stamp         <= out_info.stamp;
      ones_r               <= ones_nxt;
      zeros_r              <= zeros_nxt;
    end
  end

  assign o_corr_ones  = o_beat_valid ? CNT_ADD_W'(ones_r) : '0;
  assign o_corr_zeros = o_beat_valid ? CNT_ADD_W'(zeros_r) : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_claim_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid |-> !used_r[write_slot_r])
  else $error("output slot %0d claimed while in use", write_slot_r);

  logic hard_valid_r;

  always_ff @(posedge i_clk) begin
    hard_valid_r <= i_hard_valid;
  end

  a_check_after_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_done |-> used_r[hard_slot] && !checked_r[hard_slot])
  else $error("check result without a claimed block");

  a_write_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (hard_valid_r || decision_valid_r) |-> !(reading_r && read_slot_r == hard_slot))
  else $error("output slot written while it is read");

  a_read_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   reading_r |-> used_r[read_slot_r] && checked_r[read_slot_r])
  else $error("output of a block before its check");

  // A block passed on undecoded is marked on every beat and counts nothing.
  logic out_pass_r;

  always_ff @(posedge i_clk) begin
    if (tag_r[3].valid) out_pass_r <= tag_r[3].pass;
  end

  a_passed_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_beat_valid && out_pass_r |->
                   o_beat.uncorrectable && o_corr_ones == '0 && o_corr_zeros == '0)
  else $error("passed block left unmarked or with counts");
`endif

endmodule
