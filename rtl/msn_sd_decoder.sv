// SD decoder with 16 Chase-Pyndiah engines.
module msn_sd_decoder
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
    input logic                          i_beat_valid,
    input logic     [SD_SOFT_BEAT_W-1:0] i_beat_data,     // sample k at [3k+2:3k] = {h, q}
    input rx_beat_t                      i_beat,
    input logic                          i_beat_hdr_err,
    input logic     [     LATENCY_W-1:0] i_beat_stamp,

    // DECODED BLOCKS
    output logic                     o_beat_valid,
    output logic     [   BEAT_W-1:0] o_beat_data,
    output rx_beat_t                 o_beat,
    output logic                     o_beat_hdr_err,
    output logic     [LATENCY_W-1:0] o_beat_stamp,

    // COUNTER EVENTS
    output logic [CNT_ADD_W-1:0] o_corr_ones,
    output logic [CNT_ADD_W-1:0] o_corr_zeros,
    output logic                 o_uncorrectable,
    output logic                 o_overrun,
    output logic                 o_lof_frame
);

  localparam int LAST_HALF = SD_HALF_ITERATIONS - 1;
  localparam int WRITE_STAGE = SD_READ_LATENCY + SD_ENG_LATENCY;

  // The buffers, the output and the issue pipeline take the receive reset at once. A beat in the
  // first cycle after a release must be written, and the output must fall silent in the cycle after
  // the reset. Only the engines take it a cycle late (ENGINES).
  logic store_rst_n;

  assign store_rst_n = i_rst_n && !i_srst;

  // SCHEDULE
  logic           fill_valid;
  sd_buf_t        fill_buffer;
  sd_beat_idx_t   fill_beat;
  // The buffers need no decode flag.
  // verilator lint_off UNUSEDSIGNAL
  sd_issue_t      issue_next;
  // verilator lint_on UNUSEDSIGNAL
  sd_issue_t      issue;
  logic           claim_valid;
  sd_block_info_t claim_info;
  sd_timer_t      claim_age;

  msn_sd_dec_schedule u_schedule (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_srst        (i_srst),
      .i_frame_start (i_frame_start),
      .i_sync        (i_sync),
      .i_loss        (i_loss),
      .i_beat_valid  (i_beat_valid),
      .i_beat        (i_beat),
      .i_beat_hdr_err(i_beat_hdr_err),
      .i_beat_stamp  (i_beat_stamp),
      .o_fill_valid  (fill_valid),
      .o_fill_buffer (fill_buffer),
      .o_fill_beat   (fill_beat),
      .o_issue_next  (issue_next),
      .o_issue       (issue),
      .o_claim_valid (claim_valid),
      .o_claim_info  (claim_info),
      .o_claim_age   (claim_age),
      .o_overrun     (o_overrun),
      .o_lof_frame   (o_lof_frame)
  );

  // ISSUE PIPELINE
  // Stage k holds the issue k cycles after its buffer read, so the engines take stage 2 and
  // return stage 16.
  sd_issue_t [WRITE_STAGE:1] issue_r;

  always_ff @(posedge i_clk) begin
    issue_r[1] <= issue;
    for (int k = 2; k <= WRITE_STAGE; k++) issue_r[k] <= issue_r[k-1];
    if (!store_rst_n) begin
      for (int k = 1; k <= WRITE_STAGE; k++) issue_r[k].valid <= 1'b0;
    end
  end

  // The engines and the hard bits need no buffer number.
  // verilator lint_off UNUSEDSIGNAL
  sd_issue_t engine_in;
  sd_issue_t hard_next;
  sd_issue_t engine_out;
  // verilator lint_on UNUSEDSIGNAL
  sd_issue_t write_next;
  logic      write_back_next;
  logic      hard_next_valid;
  logic      decided_next;

  assign engine_in = issue_r[SD_READ_LATENCY];
  assign hard_next = issue_r[SD_READ_LATENCY-1];
  assign engine_out = issue_r[WRITE_STAGE];
  assign write_next = issue_r[WRITE_STAGE-1];

  // MACRO CONTROLS
  // The buffer and output RAMs register their enables and addresses for each group of macros,
  // so they take them a cycle ahead. Each one equals the next value of its issue stage.
  assign write_back_next = store_rst_n && write_next.valid && write_next.decode &&
      write_next.half != sd_half_t'(LAST_HALF);
  assign hard_next_valid = store_rst_n && hard_next.valid && hard_next.half == sd_half_t'(LAST_HALF);
  assign decided_next = store_rst_n && write_next.valid && write_next.decode &&
      write_next.half == sd_half_t'(LAST_HALF);

  // SOFT BUFFERS
  sd_band_samples_t samples;
  sd_band_soft_t    ext_in;
  sd_band_soft_t    ext_out;

  msn_sd_dec_buffers u_buffers (
      .i_clk         (i_clk),
      .i_rst_n       (store_rst_n),
      .i_fill_valid  (fill_valid),
      .i_fill_buffer (fill_buffer),
      .i_fill_beat   (fill_beat),
      .i_fill_data   (i_beat_data),
      .i_read_valid  (issue_next.valid),
      .i_read_buffer (issue_next.buffer),
      .i_read_band   (issue_next.band),
      .i_read_rows   (issue_next.half[0]),
      .i_read_first  (issue_next.half == '0),
      .o_samples     (samples),
      .o_ext         (ext_in),
      .i_write_valid (write_back_next),
      .i_write_buffer(write_next.buffer),
      .i_write_band  (write_next.band),
      .i_write_rows  (write_next.half[0]),
      .i_write_ext   (ext_out)
  );

  // ENGINES
  // Each engine takes the receive reset from a flop of its own, a cycle late. The engines see no
  // valid input in that cycle, and their valid outputs only feed the assertions, so the delay is not
  // seen. The block reset also reaches them directly, because the flops hold no value in the first
  // cycle of a power-on reset.
  sd_band_bits_t                  decision;
  logic          [SD_ENGINES-1:0] engine_valid;
  logic          [SD_ENGINES-1:0] engine_reset_r;
  logic          [SD_ENGINES-1:0] engine_rst_n;

  for (genvar e = 0; e < SD_ENGINES; e++) begin : g_engine
    (* keep *)
    always_ff @(posedge i_clk) begin
      engine_reset_r[e] <= !store_rst_n;
    end

    assign engine_rst_n[e] = i_rst_n && !engine_reset_r[e];

    msn_sd_engine u_engine (
        .i_clk     (i_clk),
        .i_rst_n   (engine_rst_n[e]),
        .i_valid   (engine_in.valid && engine_in.decode),
        .i_half    (engine_in.half),
        .i_samples (samples[e]),
        .i_ext     (ext_in[e]),
        .o_valid   (engine_valid[e]),
        .o_ext     (ext_out[e]),
        .o_decision(decision[e])
    );
  end

  // OUTPUT
  sd_band_bits_t hard;

  for (genvar e = 0; e < SD_ENGINES; e++) begin : g_hard
    always_comb begin
      for (int p = 0; p < SD_N; p++) hard[e][p] = samples[e][p][SD_SAMPLE_W-1];
    end
  end

  msn_sd_dec_output u_output (
      .i_clk           (i_clk),
      .i_rst_n         (store_rst_n),
      .i_claim_valid   (claim_valid),
      .i_claim_info    (claim_info),
      .i_claim_age     (claim_age),
      .i_hard_valid    (hard_next_valid),
      .i_hard_band     (hard_next.band),
      .i_hard          (hard),
      .i_decision_valid(decided_next),
      .i_decision_band (write_next.band),
      .i_decision      (decision),
      .o_beat_valid    (o_beat_valid),
      .o_beat_data     (o_beat_data),
      .o_beat          (o_beat),
      .o_beat_hdr_err  (o_beat_hdr_err),
      .o_beat_stamp    (o_beat_stamp),
      .o_corr_ones     (o_corr_ones),
      .o_corr_zeros    (o_corr_zeros)
  );

  assign o_uncorrectable = o_beat_valid && o_beat.last && o_beat.uncorrectable;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_engines_in_step :
  assert property (@(posedge i_clk) disable iff (!store_rst_n || engine_reset_r != '0)
                   engine_valid == {SD_ENGINES{engine_out.valid && engine_out.decode}})
  else $error("engine output out of step with the issue pipeline");

  a_engines_idle_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   engine_reset_r != '0 |-> !(engine_in.valid && engine_in.decode))
  else $error("engine input while the engines are in reset");

  // A buffer can be filled while the old block reads it for the last time, behind the reads. The
  // band of the registered issue is read at the end of this cycle and the beat written at the end
  // of the next, so the beat may fill that band.
  a_fill_behind_read :
  assert property (@(posedge i_clk) disable iff (!store_rst_n)
                   fill_valid && issue.valid && fill_buffer == issue.buffer |->
                   issue.half == sd_half_t'(LAST_HALF) && issue.half[0] &&
                   sd_band_t'(fill_beat >> 1) <= issue.band)
  else $error("buffer %0d filled ahead of its reads", fill_buffer);

  a_fill_not_written :
  assert property (@(posedge i_clk) disable iff (!store_rst_n)
                   fill_valid && engine_out.valid && engine_out.decode &&
                   engine_out.half != sd_half_t'(LAST_HALF) |-> fill_buffer != engine_out.buffer)
  else $error("buffer %0d filled while the engines write it", fill_buffer);
`endif

endmodule
