// PRBS31 test words, two held ahead so a beat can take up to two in one cycle.
module msn_tx_prbs
  import msn_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_srst,
    input  logic [1:0]               i_pop,
    output logic [1:0][CLIENT_W-1:0] o_word
);

  localparam int ROWS = 2 * CLIENT_W + PRBS_LEN;

  typedef logic [ROWS-1:0][PRBS_LEN-1:0] prbs_rows_t;

  // Row n gives q at offset n from the state bits q_0 .. q_30.
  function automatic prbs_rows_t prbs_rows();
    prbs_rows_t rows;
    for (int n = 0; n < ROWS; n++) begin
      if (n < PRBS_LEN) rows[n] = PRBS_LEN'(1) << n;
      else rows[n] = rows[n-PRBS_LEN] ^ rows[n-PRBS_TAP];
    end
    return rows;
  endfunction

  localparam prbs_rows_t PRBS_ROWS = prbs_rows();

  // Words and state reached from the all-ones start
  function automatic logic [ROWS-1:0] start_bits();
    logic [ROWS-1:0] bits;
    for (int n = 0; n < ROWS; n++) bits[n] = ^PRBS_ROWS[n];
    return bits;
  endfunction

  localparam logic [ROWS-1:0] START_BITS = start_bits();
  localparam logic [1:0][CLIENT_W-1:0] START_WORDS = START_BITS[2*CLIENT_W-1:0];
  localparam logic [PRBS_LEN-1:0] START_STATE = START_BITS[ROWS-1:2*CLIENT_W];

  logic [PRBS_LEN-1:0] state_r;  // first bit after the two held words
  logic [PRBS_LEN-1:0] state_nxt;
  logic [1:0][CLIENT_W-1:0] word_r;
  logic [1:0][CLIENT_W-1:0] word_nxt;
  logic [1:0][CLIENT_W-1:0] fresh;
  logic [PRBS_LEN-1:0] state_one;
  logic [PRBS_LEN-1:0] state_two;

  // NEXT WORDS FROM THE STATE
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < CLIENT_W; b++) begin
        fresh[w][b] = ^(PRBS_ROWS[w*CLIENT_W+b] & state_r);
      end
    end
    for (int i = 0; i < PRBS_LEN; i++) begin
      state_one[i] = ^(PRBS_ROWS[CLIENT_W+i] & state_r);
      state_two[i] = ^(PRBS_ROWS[2*CLIENT_W+i] & state_r);
    end
  end

  // ADVANCE
  always_comb begin
    word_nxt  = word_r;
    state_nxt = state_r;
    unique case (i_pop)
      2'd1: begin
        word_nxt  = {fresh[0], word_r[1]};
        state_nxt = state_one;
      end
      2'd2: begin
        word_nxt  = fresh;
        state_nxt = state_two;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      state_r <= START_STATE;
      word_r  <= START_WORDS;
    end else begin
      state_r <= state_nxt;
      word_r  <= word_nxt;
    end
  end

  assign o_word = word_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) i_pop != 2'd3);
`endif

endmodule
