// Column residues of the block being sent and of its predecessor, in flops.
module msn_hd_enc_residue
  import msn_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_srst,
    input  logic                                      i_advance,
    input  logic                                      i_s1_valid,
    input  logic                                      i_s3_valid,
    input  logic                                      i_s4_fire,   // stage 4 beat leaves
    // Stage beats come whole, and each stage uses only some of the fields.
    // verilator lint_off UNUSEDSIGNAL
    input  tx_beat_t                                  i_s1_beat,
    input  tx_beat_t                                  i_s3_beat,
    input  tx_beat_t                                  i_s4_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [BEAT_ROWS_MAX-1:0][  M_MAX-1:0] i_s4_rows,   // bit j is column j
    output logic     [BEAT_ROWS_MAX-1:0][PAR_MAX-1:0] o_prev       // for the stage 3 rows
);

  localparam int LANES = BEAT_ROWS_MAX;
  localparam int T_NUM = 3;
  localparam int COLUMNS = M_MAX;
  localparam int X_ORDER = (1 << GF_M) - 1;  // x^1023 = 1 modulo g_4
  localparam int ROWS_USED_W = ROW_W + 1;

  // CONSTANT TABLES
  function automatic logic [BCH_PAR_MAX-1:0] times_x(logic [BCH_PAR_MAX-1:0] value);
    logic [BCH_PAR_MAX:0] wide;
    wide = {value, 1'b0};
    if (wide[BCH_PAR_MAX]) wide = wide ^ GEN_POLY_T4;
    return wide[BCH_PAR_MAX-1:0];
  endfunction

  function automatic logic [BCH_PAR_MAX-1:0] x_power(int exponent);
    logic [BCH_PAR_MAX-1:0] value;
    value = BCH_PAR_MAX'(1);
    for (int i = 0; i < exponent; i++) value = times_x(value);
    return value;
  endfunction

  // Lane k of beat b holds row bK + k, whose bits carry x^(2m-2-bK-k).
  function automatic logic [NUM_M-1:0][LANES-1:0][BCH_PAR_MAX-1:0] beat_table(int beat);
    logic [NUM_M-1:0][LANES-1:0][BCH_PAR_MAX-1:0] table_value;
    int m;
    int rows;
    table_value = '0;
    for (int mi = 0; mi < NUM_M; mi++) begin
      m    = mode_m(m_sel_e'(mi));
      rows = mode_rows_per_beat(m_sel_e'(mi));
      for (int k = 0; k < rows; k++) table_value[mi][k] = x_power(2 * m - 2 - beat * rows - k);
    end
    return table_value;
  endfunction

  // Multiplication by x^-K for K rows per beat. Mask i selects the inputs that feed bit i.
  function automatic logic [NUM_M-1:0][BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] step_table();
    logic [NUM_M-1:0][BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] table_value;
    logic [BCH_PAR_MAX-1:0] power;
    table_value = '0;
    for (int mi = 0; mi < NUM_M; mi++) begin
      power = x_power(X_ORDER - int'(mode_rows_per_beat(m_sel_e'(mi))));
      for (int j = 0; j < BCH_PAR_MAX; j++) begin
        for (int i = 0; i < BCH_PAR_MAX; i++) table_value[mi][i][j] = power[i];
        power = times_x(power);
      end
    end
    return table_value;
  endfunction

  localparam logic [NUM_M-1:0][LANES-1:0][BCH_PAR_MAX-1:0] FIRST = beat_table(0);
  localparam logic [NUM_M-1:0][LANES-1:0][BCH_PAR_MAX-1:0] SECOND = beat_table(1);
  localparam logic [NUM_M-1:0][BCH_PAR_MAX-1:0][BCH_PAR_MAX-1:0] STEP = step_table();

  // ROW CONSTANTS, STAGE 1 TO 4
  logic                                s1_block;
  logic   [LANES-1:0][BCH_PAR_MAX-1:0] row_const;
  logic   [LANES-1:0][BCH_PAR_MAX-1:0] following_const_nxt;
  logic   [LANES-1:0][BCH_PAR_MAX-1:0] following_const_r;
  logic   [LANES-1:0][BCH_PAR_MAX-1:0] s2_const_r;
  t_sel_e                              s2_t_sel_r;
  logic   [LANES-1:0][BCH_PAR_MAX-1:0] s3_remainder;
  logic   [LANES-1:0]                  s3_parity;
  logic   [LANES-1:0][    PAR_MAX-1:0] s3_const_r;
  logic   [LANES-1:0][    PAR_MAX-1:0] s4_const_r;

  assign s1_block = i_s1_valid && !i_s1_beat.header;

  // The first two beats of a block take their constants from tables, which keeps the table
  // select out of the recurrence.
  always_comb begin
    logic [NUM_M-1:0][LANES-1:0][BCH_PAR_MAX-1:0] stepped_by_m;
    logic first;
    for (int mi = 0; mi < NUM_M; mi++) begin
      for (int k = 0; k < LANES; k++) begin
        for (int i = 0; i < BCH_PAR_MAX; i++) begin
          stepped_by_m[mi][k][i] = ^(following_const_r[k] & STEP[mi][i]);
        end
      end
    end

    first = i_s1_beat.row == '0;
    unique case (i_s1_beat.mode.m_sel)
      M_256: begin
        row_const           = first ? FIRST[M_256] : following_const_r;
        following_const_nxt = first ? SECOND[M_256] : stepped_by_m[M_256];
      end
      M_320: begin
        row_const           = first ? FIRST[M_320] : following_const_r;
        following_const_nxt = first ? SECOND[M_320] : stepped_by_m[M_320];
      end
      M_384: begin
        row_const           = first ? FIRST[M_384] : following_const_r;
        following_const_nxt = first ? SECOND[M_384] : stepped_by_m[M_384];
      end
      M_448: begin
        row_const           = first ? FIRST[M_448] : following_const_r;
        following_const_nxt = first ? SECOND[M_448] : stepped_by_m[M_448];
      end
      default: begin
        row_const           = first ? FIRST[M_512] : following_const_r;
        following_const_nxt = first ? SECOND[M_512] : stepped_by_m[M_512];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s1_block) following_const_r <= following_const_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      s2_const_r <= row_const;
      s2_t_sel_r <= i_s1_beat.mode.t_sel;
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic [T_NUM-1:0][BCH_PAR_MAX-1:0] remainder;
    logic [T_NUM-1:0]                  parity;

    for (genvar ti = 0; ti < T_NUM; ti++) begin : g_t
      msn_hd_enc_reduce #(
          .T_SEL(t_sel_e'(ti))
      ) u_reduce (
          .i_value    (s2_const_r[k]),
          .o_remainder(remainder[ti]),
          .o_parity   (parity[ti])
      );
    end

    always_comb begin
      unique case (s2_t_sel_r)
        T_2: begin
          s3_remainder[k] = remainder[0];
          s3_parity[k]    = parity[0];
        end
        T_3: begin
          s3_remainder[k] = remainder[1];
          s3_parity[k]    = parity[1];
        end
        default: begin
          s3_remainder[k] = remainder[2];
          s3_parity[k]    = parity[2];
        end
      endcase
    end
  end

  // Bit 40 of a constant is the column parity bit (1) plus the parity of its remainder.
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int k = 0; k < LANES; k++) s3_const_r[k] <= {~s3_parity[k], s3_remainder[k]};
      s4_const_r <= s3_const_r;
    end
  end

  // BLOCK BEING SENT
  // Residues are held as bit planes, plane i holding bit i of every column.
  logic                            s4_block_fire;
  logic [PAR_MAX-1:0][COLUMNS-1:0] build_nxt;
  logic [PAR_MAX-1:0][COLUMNS-1:0] build_r;

  assign s4_block_fire = i_s4_fire && !i_s4_beat.header;

  always_comb begin
    logic [LANES-1:0][COLUMNS-1:0] terms;
    for (int i = 0; i < PAR_MAX; i++) begin
      for (int k = 0; k < LANES; k++) terms[k] = i_s4_rows[k] & {COLUMNS{s4_const_r[k][i]}};
      for (int width = LANES; width > 1; width = width / 2) begin
        for (int n = 0; n < width / 2; n++) terms[n] = terms[2*n] ^ terms[2*n+1];
      end
      build_nxt[i] = ((i_s4_beat.row == '0) ? '0 : build_r[i]) ^ terms[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_block_fire) build_r <= build_nxt;
  end

  // PREDECESSOR
  // The store is loaded from the last beat in stage 4 and shifted by K rows as each beat passes
  // stage 3. The header beat between two blocks keeps the load clear of the first read.
  logic                            s3_block_move;
  logic [PAR_MAX-1:0][COLUMNS-1:0] prev_shifted;
  logic [PAR_MAX-1:0][COLUMNS-1:0] prev_r;

  assign s3_block_move = i_advance && i_s3_valid && !i_s3_beat.header;

  always_comb begin
    unique case (i_s3_beat.mode.m_sel)
      M_256: begin
        for (int i = 0; i < PAR_MAX; i++) prev_shifted[i] = prev_r[i] >> mode_rows_per_beat(M_256);
      end
      M_320: begin
        for (int i = 0; i < PAR_MAX; i++) prev_shifted[i] = prev_r[i] >> mode_rows_per_beat(M_320);
      end
      default: begin
        for (int i = 0; i < PAR_MAX; i++) prev_shifted[i] = prev_r[i] >> mode_rows_per_beat(M_512);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (s4_block_fire && i_s4_beat.last) prev_r <= build_nxt;
    else if (s3_block_move) prev_r <= prev_shifted;
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < PAR_MAX; i++) o_prev[k][i] = prev_r[i][k];
    end
  end

  if (LANES != 1 << $clog2(LANES)) begin : g_lanes_check
    $error("lane count must be a power of two for the XOR tree");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  [ROWS_USED_W-1:0] rows_used_r;
  logic                    prev_valid_r;
  mode_t                   prev_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      rows_used_r  <= '0;
      prev_valid_r <= 1'b0;
      prev_mode_r  <= MODE_RESET;
    end else if (s4_block_fire && i_s4_beat.last) begin
      rows_used_r  <= '0;
      prev_valid_r <= 1'b1;
      prev_mode_r  <= i_s4_beat.mode;
    end else if (s3_block_move) begin
      rows_used_r <= rows_used_r + ROWS_USED_W'(mode_rows_per_beat(i_s3_beat.mode.m_sel));
    end
  end

  // verilog_format: off
  a_load_apart_from_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    !(s4_block_fire && i_s4_beat.last && s3_block_move))
  else $error("a block beat follows the last beat of the previous block without a header");

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    s3_block_move |-> ROWS_USED_W'(i_s3_beat.row) == rows_used_r)
  else $error("block rows out of order");

  a_predecessor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    s3_block_move && !i_s3_beat.chain_start |-> prev_valid_r && prev_mode_r == i_s3_beat.mode)
  else $error("block without chain start has no predecessor in its mode");

  a_hd_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
    s3_block_move |-> i_s3_beat.mode.code == CODE_HD && mode_valid(i_s3_beat.mode))
  else $error("encoder got a mode that is not HD");
  // verilog_format: on
`endif

endmodule
