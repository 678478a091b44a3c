// Row half of the staircase parity, three stages behind the beat input.
module msn_hd_enc_row_parity
  import msn_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_advance,
    // Beat bit 2047 is always the last column of a row, which has no exponent.
    // verilator lint_off UNUSEDSIGNAL
    input  logic   [       BEAT_W-1:0]              i_data,
    // verilator lint_on UNUSEDSIGNAL
    input  m_sel_e                                  i_m_sel,
    input  t_sel_e                                  i_t_sel,
    output logic   [BEAT_ROWS_MAX-1:0][PAR_MAX-1:0] o_row_part  // {parity bit, remainder}
);

  localparam int LANES = BEAT_ROWS_MAX;
  localparam int T_NUM = 3;
  localparam int EXPONENTS = M_MAX - 1;  // row bit c has exponent m-2-c
  localparam int LOW_W = EXPONENTS / 2 + 1;
  localparam int EXT = BCH_PAR_MAX;  // parity bit index in a residue

  // Mask i selects the exponents e whose x^e mod g_4 has bit i set. The parity mask takes all.
  function automatic logic [PAR_MAX-1:0][EXPONENTS-1:0] row_masks();
    logic [PAR_MAX-1:0][EXPONENTS-1:0] masks;
    logic [BCH_PAR_MAX:0] power;
    power = PAR_MAX'(1);
    for (int e = 0; e < EXPONENTS; e++) begin
      for (int i = 0; i < BCH_PAR_MAX; i++) masks[i][e] = power[i];
      masks[EXT][e] = 1'b1;
      power = power << 1;
      if (power[BCH_PAR_MAX]) power = power ^ GEN_POLY_T4;
    end
    return masks;
  endfunction

  localparam logic [PAR_MAX-1:0][EXPONENTS-1:0] ROW_MASK = row_masks();

  // STAGE 1: ROWS BY EXPONENT
  logic   [    NUM_M-1:0]                               m_hot;
  logic   [    NUM_M-1:0][    LANES-1:0][EXPONENTS-1:0] by_mode;
  logic   [EXPONENTS-1:0]                               info_mask;
  logic   [    LANES-1:0][EXPONENTS-1:0]                exponent_nxt;
  logic   [    LANES-1:0][EXPONENTS-1:0]                exponent_r;
  t_sel_e                                               s1_t_sel_r;

  for (genvar mi = 0; mi < NUM_M; mi++) begin : g_mode
    localparam int M = mode_m(m_sel_e'(mi));
    localparam int ROWS = mode_rows_per_beat(m_sel_e'(mi));

    assign m_hot[mi] = i_m_sel == m_sel_e'(mi);

    for (genvar k = 0; k < LANES; k++) begin : g_lane
      if (k < ROWS) begin : g_used
        logic [M-2:0] reversed;
        assign reversed = {<<{i_data[k*M+:M-1]}};
        assign by_mode[mi][k] = EXPONENTS'(reversed);
      end else begin : g_unused
        assign by_mode[mi][k] = '0;
      end
    end
  end

  // Parity columns are cleared here, so the encoder ignores what the builder left in them.
  always_comb begin
    info_mask = '1;
    unique case (i_t_sel)
      T_2:     info_mask[GF_M*2-1:0] = '0;
      T_3:     info_mask[GF_M*3-1:0] = '0;
      default: info_mask[BCH_PAR_MAX-1:0] = '0;
    endcase
  end

  always_comb begin
    exponent_nxt = '0;
    for (int mi = 0; mi < NUM_M; mi++) begin
      for (int k = 0; k < LANES; k++) begin
        exponent_nxt[k] = exponent_nxt[k] | (by_mode[mi][k] & {EXPONENTS{m_hot[mi]}});
      end
    end
    for (int k = 0; k < LANES; k++) exponent_nxt[k] = exponent_nxt[k] & info_mask;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      exponent_r <= exponent_nxt;
      s1_t_sel_r <= i_t_sel;
    end
  end

  // STAGE 2: HALF SUMS
  logic   [LANES-1:0][1:0][PAR_MAX-1:0] half_nxt;
  logic   [LANES-1:0][1:0][PAR_MAX-1:0] half_r;
  t_sel_e                               s2_t_sel_r;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < PAR_MAX; i++) begin
        half_nxt[k][0][i] = ^(exponent_r[k][LOW_W-1:0] & ROW_MASK[i][LOW_W-1:0]);
        half_nxt[k][1][i] = ^(exponent_r[k][EXPONENTS-1:LOW_W] & ROW_MASK[i][EXPONENTS-1:LOW_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      half_r     <= half_nxt;
      s2_t_sel_r <= s1_t_sel_r;
    end
  end

  // STAGE 3: REDUCE TO G_T
  // The sums are reduced for every t and t is selected after the register, so the reduction and
  // the select fall in different cycles.
  logic   [LANES-1:0][PAR_MAX-1:0]                  sum;
  logic   [LANES-1:0][  T_NUM-1:0][BCH_PAR_MAX-1:0] remainder;
  logic   [LANES-1:0][  T_NUM-1:0]                  remainder_parity;
  logic   [LANES-1:0][  T_NUM-1:0][    PAR_MAX-1:0] row_part_r;
  t_sel_e                                           s3_t_sel_r;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    assign sum[k] = half_r[k][0] ^ half_r[k][1];

    for (genvar ti = 0; ti < T_NUM; ti++) begin : g_t
      msn_hd_enc_reduce #(
          .T_SEL(t_sel_e'(ti))
      ) u_reduce (
          .i_value    (sum[k][BCH_PAR_MAX-1:0]),
          .o_remainder(remainder[k][ti]),
          .o_parity   (remainder_parity[k][ti])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int k = 0; k < LANES; k++) begin
        for (int ti = 0; ti < T_NUM; ti++) begin
          row_part_r[k][ti] <= {sum[k][EXT] ^ remainder_parity[k][ti], remainder[k][ti]};
        end
      end
      s3_t_sel_r <= s2_t_sel_r;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      unique case (s3_t_sel_r)
        T_2:     o_row_part[k] = row_part_r[k][0];
        T_3:     o_row_part[k] = row_part_r[k][1];
        default: o_row_part[k] = row_part_r[k][2];
      endcase
    end
  end

endmodule
