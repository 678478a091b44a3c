// Staircase encoder for the HD build, one beat per cycle with a four-stage pipeline.
module msn_hd_encoder
  import msn_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_srst,
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic     [BEAT_W-1:0] i_beat_data,
    input  tx_beat_t              i_beat,
    output logic                  o_coded_valid,
    input  logic                  i_coded_ready,
    output logic     [BEAT_W-1:0] o_coded_data,
    output tx_beat_t              o_coded_beat
);

  localparam int LANES = BEAT_ROWS_MAX;
  localparam int EXT = BCH_PAR_MAX;

  // PIPELINE CONTROL
  // Every stage moves together, so a beat never overtakes a bubble and the header between two
  // blocks always separates the last beat of one block from the first beat of the next. The stall
  // enable is the ready register of the output slice, because it reaches every flop of the
  // encoder. A bubble in stage 4 therefore waits too, which the two slice entries cover.
  logic reset_now;
  logic advance;
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;

  assign reset_now    = !i_rst_n || i_srst;
  assign o_beat_ready = advance && !reset_now;

  always_ff @(posedge i_clk) begin
    if (reset_now) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= i_beat_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  // STAGES 1 TO 3
  tx_beat_t              s1_beat_r;
  tx_beat_t              s2_beat_r;
  tx_beat_t              s3_beat_r;
  logic     [BEAT_W-1:0] s1_data_r;
  logic     [BEAT_W-1:0] s2_data_r;
  logic     [BEAT_W-1:0] s3_data_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_beat_r <= i_beat;
      s1_data_r <= i_beat_data;
      s2_beat_r <= s1_beat_r;
      s2_data_r <= s1_data_r;
      s3_beat_r <= s2_beat_r;
      s3_data_r <= s2_data_r;
    end
  end

  logic [LANES-1:0][PAR_MAX-1:0] row_part;

  msn_hd_enc_row_parity u_row_parity (
      .i_clk     (i_clk),
      .i_advance (advance),
      .i_data    (i_beat_data),
      .i_m_sel   (i_beat.mode.m_sel),
      .i_t_sel   (i_beat.mode.t_sel),
      .o_row_part(row_part)
  );

  // COLUMN RESIDUES
  logic                              s4_fire;
  tx_beat_t                          s4_beat_r;
  logic     [LANES-1:0][  M_MAX-1:0] s4_rows_r;
  logic     [LANES-1:0][PAR_MAX-1:0] prev_part;

  assign s4_fire = s4_valid_r && advance;

  msn_hd_enc_residue u_residue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_srst    (i_srst),
      .i_advance (advance),
      .i_s1_valid(s1_valid_r),
      .i_s1_beat (s1_beat_r),
      .i_s3_valid(s3_valid_r),
      .i_s3_beat (s3_beat_r),
      .i_s4_fire (s4_fire),
      .i_s4_beat (s4_beat_r),
      .i_s4_rows (s4_rows_r),
      .o_prev    (prev_part)
  );

  // STAGE 4: PARITY INTO THE ROWS
  logic [ LANES-1:0][PAR_MAX-1:0] parity;
  logic [BEAT_W-1:0]              s4_data_nxt;
  logic [ LANES-1:0][  M_MAX-1:0] s4_rows_nxt;
  logic [BEAT_W-1:0]              s4_data_r;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      parity[k] = row_part[k] ^ (s3_beat_r.chain_start ? '0 : prev_part[k]);
    end
  end

  logic [      NUM_M-1:0]                        m_hot;
  logic [      NUM_M-1:0][BEAT_W-1:0]            coded_by_mode;
  logic [      NUM_M-1:0][ LANES-1:0][M_MAX-1:0] rows_by_mode;
  logic [BCH_PAR_MAX-1:0]                        parity_exponent;  // exponents below 10t

  always_comb begin
    unique case (s3_beat_r.mode.t_sel)
      T_2:     parity_exponent = BCH_PAR_MAX'({GF_M * 2{1'b1}});
      T_3:     parity_exponent = BCH_PAR_MAX'({GF_M * 3{1'b1}});
      default: parity_exponent = '1;
    endcase
  end

  for (genvar mi = 0; mi < NUM_M; mi++) begin : g_mode
    localparam int M = mode_m(m_sel_e'(mi));
    localparam int ROWS = mode_rows_per_beat(m_sel_e'(mi));

    assign m_hot[mi] = !s3_beat_r.header && s3_beat_r.mode.m_sel == m_sel_e'(mi);

    for (genvar k = 0; k < LANES; k++) begin : g_lane
      if (k < ROWS) begin : g_used
        always_comb begin
          rows_by_mode[mi][k] = '0;
          rows_by_mode[mi][k][M-1:0] = s3_data_r[k*M+:M];
          for (int e = 0; e < BCH_PAR_MAX; e++) begin
            if (parity_exponent[e]) rows_by_mode[mi][k][M-2-e] = parity[k][e];
          end
          rows_by_mode[mi][k][M-1] = parity[k][EXT];
        end

        assign coded_by_mode[mi][k*M+:M] = rows_by_mode[mi][k][M-1:0];
      end else begin : g_unused
        assign rows_by_mode[mi][k] = '0;
      end
    end

    if (ROWS * M < BEAT_W) begin : g_tail
      assign coded_by_mode[mi][BEAT_W-1:ROWS*M] = s3_data_r[BEAT_W-1:ROWS*M];
    end
  end

  // Headers and bubbles pass unchanged.
  always_comb begin
    s4_data_nxt = (m_hot == '0) ? s3_data_r : '0;
    s4_rows_nxt = '0;
    for (int mi = 0; mi < NUM_M; mi++) begin
      s4_data_nxt = s4_data_nxt | (coded_by_mode[mi] & {BEAT_W{m_hot[mi]}});
      for (int k = 0; k < LANES; k++) begin
        s4_rows_nxt[k] = s4_rows_nxt[k] | (rows_by_mode[mi][k] & {M_MAX{m_hot[mi]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s4_beat_r <= s3_beat_r;
      s4_data_r <= s4_data_nxt;
      s4_rows_r <= s4_rows_nxt;
    end
  end

  // OUTPUT SLICE
  msn_beat_skid #(
      .WIDTH($bits(tx_beat_t) + BEAT_W)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(s4_valid_r),
      .o_ready(advance),
      .i_data ({s4_beat_r, s4_data_r}),
      .o_valid(o_coded_valid),
      .i_ready(i_coded_ready),
      .o_data ({o_coded_beat, o_coded_data})
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_output_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    o_coded_valid && !i_coded_ready
    |=> o_coded_valid && $stable(o_coded_data) && $stable(o_coded_beat))
  else $error("coded beat changed while stalled");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (reset_now)
    i_beat_valid && !o_beat_ready
    |=> i_beat_valid && $stable(i_beat_data) && $stable(i_beat))
  else $error("input beat changed while stalled");
  // verilog_format: on
`endif

endmodule
