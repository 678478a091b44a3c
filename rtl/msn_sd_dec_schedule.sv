// Period timer, buffer roles and half-iteration issue of the SD decoder.
module msn_sd_dec_schedule
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // ALIGNER
    input logic i_frame_start,
    input logic i_sync,
    input logic i_loss,

    // RECEIVED BLOCKS
    input logic                     i_beat_valid,
    input rx_beat_t                 i_beat,
    input logic                     i_beat_hdr_err,
    input logic     [LATENCY_W-1:0] i_beat_stamp,

    // FILL
    output logic         o_fill_valid,
    output sd_buf_t      o_fill_buffer,
    output sd_beat_idx_t o_fill_beat,

    // ISSUE
    output sd_issue_t o_issue_next,  // the issue of the next cycle, for the buffer macros
    output sd_issue_t o_issue,

    // OUTPUT CLAIM
    output logic           o_claim_valid,  // with the first issue of a block's last half-iteration
    output sd_block_info_t o_claim_info,
    output sd_timer_t      o_claim_age,    // cycles since the block's frame start

    // EVENTS
    output logic o_overrun,
    output logic o_lof_frame
);

  localparam int OLD_SLOT_FIRST = 3;  // half-iterations 3 to 5 run in the second period
  // The old block reads band k of its buffer in its last slot at phase 65 + k and writes nothing
  // back, and beats arrive at most one per cycle with two per band and are written a cycle later.
  // A block whose first beat comes at phase 65 or later fills that buffer behind the reads.
  localparam int REUSE_PHASE = SD_FINAL_PHASE + 1;
  localparam sd_timer_t TIMER_MAX = '1;

  logic rst;

  assign rst = !i_rst_n || i_srst;

  function automatic sd_timer_t timer_step(sd_timer_t value);
    return (value == TIMER_MAX) ? value : value + 1'b1;
  endfunction

  // FRAME STARTS
  logic      seen_frame_r;
  sd_timer_t since_frame_r;
  sd_timer_t gap_r;  // between the last two frame starts
  logic      overrun_pending_r;
  logic      overrun;

  assign overrun = i_frame_start && seen_frame_r && since_frame_r < sd_timer_t'(SD_MIN_FRAME_CYCLES);

  always_ff @(posedge i_clk) begin
    if (rst) begin
      seen_frame_r      <= 1'b0;
      since_frame_r     <= TIMER_MAX;
      gap_r             <= sd_timer_t'(SD_FLYWHEEL_RESET);
      overrun_pending_r <= 1'b0;
    end else if (i_frame_start) begin
      seen_frame_r      <= 1'b1;
      since_frame_r     <= sd_timer_t'(1);
      overrun_pending_r <= overrun;
      if (seen_frame_r) gap_r <= since_frame_r;
    end else begin
      since_frame_r <= timer_step(since_frame_r);
    end
  end

  // BUFFER ROLES
  logic                       fill_active_r;
  sd_buf_t                    fill_buffer_r;
  logic                       complete_valid_r;
  sd_buf_t                    complete_buffer_r;
  logic                       new_valid_r;
  sd_buf_t                    new_buffer_r;
  logic                       new_pass_r;  // the new block is passed on undecoded
  logic                       old_valid_r;
  sd_buf_t                    old_buffer_r;
  logic                       old_overrun_r;  // kept apart because a new fill rewrites info_r
  logic      [SD_BUFFERS-1:0] busy;
  sd_timer_t                  phase_r;  // 0 in the cycle after a tick
  logic                       free_found;
  sd_buf_t                    free_buffer;

  always_comb begin
    busy = '0;
    if (fill_active_r) busy[fill_buffer_r] = 1'b1;
    if (complete_valid_r) busy[complete_buffer_r] = 1'b1;
    if (new_valid_r) busy[new_buffer_r] = 1'b1;
    if (old_valid_r && phase_r < sd_timer_t'(REUSE_PHASE)) busy[old_buffer_r] = 1'b1;
    free_found  = 1'b0;
    free_buffer = '0;
    for (int b = SD_BUFFERS - 1; b >= 0; b--) begin
      if (!busy[b]) begin
        free_found  = 1'b1;
        free_buffer = sd_buf_t'(b);
      end
    end
  end

  // FILL
  // A first beat restarts the buffer of a block still filling, whose rest was lost. The period
  // spacing leaves a buffer free for every first beat on a line within the interface limits, and
  // a_block_taken checks it. Nothing is written in reset, where the buffer number is not yet
  // defined.
  logic    first;
  logic    fill_valid;
  sd_buf_t fill_buffer;
  logic    completing;

  assign first = i_beat_valid && i_beat.first;

  always_comb begin
    fill_buffer = fill_active_r ? fill_buffer_r : free_buffer;
    fill_valid  = i_beat_valid && !rst && (fill_active_r || (first && free_found));
  end

  assign completing = fill_valid && i_beat.last;
  assign o_fill_valid = fill_valid;
  assign o_fill_buffer = fill_buffer;
  assign o_fill_beat = i_beat.row[SD_BEAT_IDX_W+2:3];

  // BLOCK INFO
  sd_block_info_t [SD_BUFFERS-1:0] info_r;
  sd_timer_t      [SD_BUFFERS-1:0] age_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < SD_BUFFERS; b++) begin
      if (fill_valid && first && fill_buffer == sd_buf_t'(b)) begin
        info_r[b] <= '{
            beat: i_beat,
            hdr_err: i_beat_hdr_err,
            stamp: i_beat_stamp,
            overrun: overrun_pending_r
        };
        age_r[b] <= timer_step(since_frame_r);
      end else begin
        age_r[b] <= timer_step(age_r[b]);
      end
    end
  end

  // PERIOD TIMER
  logic      sync_r;
  logic      lost_r;
  logic      run_r;  // a block has been decoded since the reset
  logic      tick_pending_r;
  sd_timer_t period_r;  // flywheel period
  logic      loss_event;
  logic      request;
  logic      spaced;
  logic      tick_real;
  logic      tick_flywheel;
  logic      tick;

  assign loss_event = i_loss || (sync_r && !i_sync);
  assign request = since_frame_r == sd_timer_t'(SD_TICK_DELAY);
  assign spaced = phase_r >= sd_timer_t'(SD_PASS_PERIOD - 1) &&
      (new_pass_r || phase_r >= sd_timer_t'(SD_MIN_PERIOD - 1));
  assign tick_real = (request || tick_pending_r) && spaced;
  assign tick_flywheel = lost_r && run_r && !request && !tick_pending_r && phase_r >= period_r - 1'b1;
  assign tick = tick_real || tick_flywheel;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      sync_r         <= 1'b0;
      lost_r         <= 1'b0;
      run_r          <= 1'b0;
      tick_pending_r <= 1'b0;
      phase_r        <= TIMER_MAX;
      period_r       <= sd_timer_t'(SD_FLYWHEEL_RESET);
    end else begin
      sync_r <= i_sync;
      tick_pending_r <= (request || tick_pending_r) && !spaced;

      if (i_frame_start) begin
        lost_r <= 1'b0;
      end else if (loss_event) begin
        lost_r <= 1'b1;
      end

      if (loss_event && !lost_r) begin
        period_r <= (gap_r < sd_timer_t'(SD_MIN_PERIOD)) ? sd_timer_t'(SD_MIN_PERIOD) : gap_r;
      end

      if (tick && (completing || complete_valid_r)) run_r <= 1'b1;

      // A frame start after a loss, with no block left to decode, starts the periods afresh.
      if (tick) begin
        phase_r <= '0;
      end else if (i_frame_start && lost_r && !complete_valid_r && !new_valid_r && !old_valid_r) begin
        phase_r <= TIMER_MAX;
      end else begin
        phase_r <= timer_step(phase_r);
      end
    end
  end

  // ROLE CHANGES
  sd_buf_t waiting_buffer;

  assign waiting_buffer = completing ? fill_buffer : complete_buffer_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      fill_active_r    <= 1'b0;
      complete_valid_r <= 1'b0;
      new_valid_r      <= 1'b0;
      new_pass_r       <= 1'b0;
      old_valid_r      <= 1'b0;
    end else begin
      if (loss_event || completing) begin
        fill_active_r <= 1'b0;
      end else if (fill_valid && first) begin
        fill_active_r <= 1'b1;
      end

      if (fill_valid && first) fill_buffer_r <= fill_buffer;

      if (tick) begin
        old_valid_r      <= new_valid_r;
        old_buffer_r     <= new_buffer_r;
        old_overrun_r    <= new_pass_r;
        new_valid_r      <= completing || complete_valid_r;
        new_buffer_r     <= waiting_buffer;
        new_pass_r       <= (completing || complete_valid_r) && info_r[waiting_buffer].overrun;
        complete_valid_r <= 1'b0;
      end else begin
        if (completing) begin
          complete_valid_r  <= 1'b1;
          complete_buffer_r <= fill_buffer;
        end
        if (phase_r == sd_timer_t'(SD_FREE_PHASE)) old_valid_r <= 1'b0;
      end
    end
  end

  // ISSUE
  localparam int HALF_SLOT_W = $clog2(SD_HALF_SLOTS);

  logic      [HALF_SLOT_W-1:0] slot;
  logic                        slot_old;
  logic                        slot_block;
  sd_half_t                    slot_half;
  logic                        slot_decode;
  logic                        slot_reads;
  sd_issue_t                   issue_nxt;

  // A passed block reads its buffer only in its last half-iteration, for the hard bits.
  always_comb begin
    slot = HALF_SLOT_W'(phase_r >> SD_BAND_W);
    slot_old = !slot[0];
    slot_block = slot_old ? old_valid_r : new_valid_r;
    slot_half = slot_old ? sd_half_t'(OLD_SLOT_FIRST + 32'(slot >> 1)) : sd_half_t'(slot >> 1);
    slot_decode = slot_old ? !old_overrun_r : !new_pass_r;
    slot_reads = slot_decode || slot_half == sd_half_t'(SD_HALF_ITERATIONS - 1);
    issue_nxt = '{
        valid: phase_r < sd_timer_t'(SD_ISSUE_CYCLES) && slot_block && slot_reads,
        buffer: slot_old ? old_buffer_r : new_buffer_r,
        band: sd_band_t'(phase_r),
        half: slot_half,
        decode: slot_decode
    };
  end

  always_comb begin
    o_issue_next = issue_nxt;
    o_issue_next.valid = issue_nxt.valid && !rst;
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      o_issue.valid <= 1'b0;
      o_claim_valid <= 1'b0;
    end else begin
      o_issue.valid <= issue_nxt.valid;
      o_claim_valid <= old_valid_r && phase_r == sd_timer_t'(SD_FINAL_PHASE);
    end
  end

  always_ff @(posedge i_clk) begin
    o_issue.buffer <= issue_nxt.buffer;
    o_issue.band   <= issue_nxt.band;
    o_issue.half   <= issue_nxt.half;
    o_issue.decode <= issue_nxt.decode;
    o_claim_info   <= info_r[old_buffer_r];
    o_claim_age    <= timer_step(age_r[old_buffer_r]);
  end

  // EVENTS
  assign o_overrun   = overrun;
  assign o_lof_frame = tick_flywheel && !(completing || complete_valid_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_start_in_sync :
  assert property (@(posedge i_clk) disable iff (rst) i_frame_start |-> i_sync)
  else $error("frame start out of sync");

  sd_beat_idx_t expected_beat_r;

  always_ff @(posedge i_clk) begin
    if (fill_valid) expected_beat_r <= o_fill_beat + 1'b1;
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (rst)
                   fill_valid && !first |-> o_fill_beat == expected_beat_r)
  else $error("beat %0d out of order", o_fill_beat);

  a_first_beat_row :
  assert property (@(posedge i_clk) disable iff (rst) first |-> i_beat.row == '0)
  else $error("first beat with row %0d", i_beat.row);

  // The beats of a block follow the line, so the first comes no earlier than its frame start plus
  // SD_FIRST_BEAT_MIN cycles and the last after the tick of the block before it.
  a_first_beat_late :
  assert property (@(posedge i_clk) disable iff (rst)
                   first |-> since_frame_r >= sd_timer_t'(SD_FIRST_BEAT_MIN))
  else $error("first beat %0d cycles after its frame start", since_frame_r);

  a_last_beat_late :
  assert property (@(posedge i_clk) disable iff (rst)
                   completing && !first |-> age_r[fill_buffer] >= sd_timer_t'(SD_LAST_BEAT_MIN))
  else $error("last beat %0d cycles after its frame start", age_r[fill_buffer]);

  a_complete_at_tick :
  assert property (@(posedge i_clk) disable iff (rst) completing |-> !complete_valid_r)
  else $error("block completed while the previous one waits for its period");

  a_roles_distinct :
  assert property (@(posedge i_clk) disable iff (rst)
                   new_valid_r && old_valid_r |-> new_buffer_r != old_buffer_r)
  else $error("one buffer in two roles");

  a_tick_spacing :
  assert property (@(posedge i_clk) disable iff (rst) tick |-> spaced)
  else $error("period shorter than its spacing");

  // Every block that starts is stored, and every complete block reaches a period.
  a_block_taken :
  assert property (@(posedge i_clk) disable iff (rst) first |-> fill_valid)
  else $error("block refused, no buffer free");

  a_tick_after_old_reads :
  assert property (@(posedge i_clk) disable iff (rst)
                   tick && old_valid_r |-> phase_r >= sd_timer_t'(SD_FREE_PHASE - 1))
  else $error("tick cuts the last half-iteration of the old block");

  a_decoded_spacing :
  assert property (@(posedge i_clk) disable iff (rst)
                   tick && new_valid_r && !new_pass_r |-> phase_r >= sd_timer_t'(SD_MIN_PERIOD - 1))
  else $error("tick before the write-back of a decoded block");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (rst) request |-> !tick_pending_r)
  else $error("frame start before the previous tick");
`endif

endmodule
