// Period timer of the HD decoder.
module msn_hd_sched_timer
  import msn_hd_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // ALIGNER
    input logic i_frame_start,
    input logic i_sync,
    input logic i_loss,

    // BLOCKS
    input logic i_epoch_start,  // a block opens an empty window in this cycle
    input logic i_complete,     // a complete block waits for its period

    output logic   o_tick,         // TICK_LEAD cycles before a period starts
    output logic   o_tick_real,    // the tick follows a frame start
    output logic   o_lost,         // no block may enter until the window is empty
    output timer_t o_phase,        // cycles since the last tick
    output timer_t o_since_frame,  // cycles since the last frame start
    output logic   o_lof_frame     // a flywheel period without a new block
);

  // FRAME START DELAY
  // A window that starts now begins its periods with the next frame start, so the line is cleared.
  logic [FRAME_TO_TICK-1:0] frame_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst || i_epoch_start) begin
      frame_delay_r <= '0;
    end else begin
      frame_delay_r <= {frame_delay_r[FRAME_TO_TICK-2:0], i_frame_start};
    end
  end

  // STATE
  logic   run_r;  // a window has been opened since the reset
  logic   lost_r;
  logic   sync_r;
  timer_t phase_r;
  timer_t period_r;  // flywheel period
  timer_t since_frame_r;
  timer_t frame_gap_r;  // between the last two frame starts
  logic   loss_event;
  logic   tick_real;
  logic   tick_flywheel;

  assign loss_event    = i_loss || (sync_r && !i_sync);
  assign tick_real     = frame_delay_r[FRAME_TO_TICK-1] && run_r && !lost_r;
  assign tick_flywheel = run_r && lost_r && phase_r == period_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      run_r         <= 1'b0;
      lost_r        <= 1'b0;
      sync_r        <= 1'b0;
      phase_r       <= '1;
      period_r      <= '1;
      since_frame_r <= '1;
      frame_gap_r   <= '1;
    end else begin
      sync_r <= i_sync;

      if (i_epoch_start) begin
        run_r  <= 1'b1;
        lost_r <= 1'b0;
      end else if (loss_event) begin
        lost_r <= 1'b1;
      end

      // The flywheel step is c(L + 1) - c(L), frame L + 1 being the one whose alignment word is
      // bad. When that word ends in the next line word, the aligner still flags the frame start,
      // which then waits in the delay line at the loss.
      if (loss_event && !lost_r) begin
        period_r <= (frame_delay_r != '0) ? frame_gap_r : since_frame_r;
      end

      if (i_epoch_start || tick_real || tick_flywheel) begin
        phase_r <= timer_t'(1);
      end else if (phase_r != '1) begin
        phase_r <= phase_r + 1'b1;
      end

      if (i_frame_start) begin
        since_frame_r <= timer_t'(1);
        frame_gap_r   <= since_frame_r;
      end else if (since_frame_r != '1) begin
        since_frame_r <= since_frame_r + 1'b1;
      end
    end
  end

  // A window that opens in the cycle of a tick takes over from the old one.
  assign o_tick = (tick_real || tick_flywheel) && !i_epoch_start;
  assign o_tick_real = tick_real && !i_epoch_start;
  assign o_lost = lost_r;
  assign o_phase = phase_r;
  assign o_since_frame = since_frame_r;
  assign o_lof_frame = tick_flywheel && !i_complete;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_start_in_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_frame_start |-> i_sync)
  else $error("frame start out of sync");

  a_period_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   tick_real || tick_flywheel |-> phase_r > timer_t'(OUT_PHASE_MIN))
  else $error("period of %0d cycles", phase_r);
`endif

endmodule
