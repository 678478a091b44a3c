// PRBS31 checker on the receive client words, with lock and an exact bit-error count.
module msn_prbs_checker
  import msn_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_srst,
    input  logic                 i_enable,
    input  logic                 i_valid,
    input  logic [ CLIENT_W-1:0] i_word,
    output logic [CNT_ADD_W-1:0] o_err_add,
    output logic                 o_error,
    output logic                 o_lock,
    output logic                 o_lock_loss
);

  localparam int RELOAD_WORDS = 64;
  localparam int RUN_W = $clog2(RELOAD_WORDS);
  localparam int ROWS = PRBS_LEN + CLIENT_W;
  localparam int STATE_LSB = CLIENT_W - PRBS_LEN;
  localparam int ERR_W = $clog2(CLIENT_W + 1);

  typedef logic [ROWS-1:0][PRBS_LEN-1:0] prbs_rows_t;

  // Row n gives the bit n places after the oldest state bit as a mask of the state.
  function automatic prbs_rows_t prbs_rows();
    prbs_rows_t rows;
    for (int n = 0; n < ROWS; n++) begin
      if (n < PRBS_LEN) rows[n] = PRBS_LEN'(1) << n;
      else rows[n] = rows[n-PRBS_LEN] ^ rows[n-PRBS_TAP];
    end
    return rows;
  endfunction

  localparam prbs_rows_t PRBS_ROWS = prbs_rows();

  // INPUT STAGE
  logic                         enable_r;
  logic                         word_valid_r;
  logic [    CLIENT_W-1:0]      word_r;

  // PREDICT STAGE
  logic                         loading_r;  // the next word is loaded
  logic                         loading_nxt;
  logic [    PRBS_LEN-1:0]      state_r;  // last 31 bits of the sequence
  logic [    PRBS_LEN-1:0]      state_nxt;
  logic [    CLIENT_W-1:0]      predicted;
  logic                         load_word;
  logic                         check_word;
  logic                         check_r;
  logic [    CLIENT_W-1:0]      diff_r;

  // WORD STAGE
  logic                         check_enable_r;
  logic                         errored;
  logic                         reload;
  logic [       RUN_W-1:0]      run_r;  // consecutive words with errors
  logic [       RUN_W-1:0]      run_nxt;
  logic                         lock_r;
  logic                         lock_nxt;
  logic                         lock_loss_r;

  // ADDER TREE, EACH SUM NAMED BY THE BITS IT COVERS
  logic [  CLIENT_W/2-1:0][1:0] sum_2;
  logic [  CLIENT_W/4-1:0][2:0] sum_4;
  logic [  CLIENT_W/8-1:0][3:0] sum_8;
  logic [ CLIENT_W/16-1:0][4:0] sum_16;
  logic                         group_valid_r;
  logic [ CLIENT_W/16-1:0][4:0] sum_16_r;
  logic [ CLIENT_W/32-1:0][5:0] sum_32;
  logic [ CLIENT_W/64-1:0][6:0] sum_64;
  logic [CLIENT_W/128-1:0][7:0] sum_128;
  logic                         part_valid_r;
  logic [CLIENT_W/128-1:0][7:0] sum_128_r;
  logic [CLIENT_W/256-1:0][8:0] sum_256;
  logic [CLIENT_W/512-1:0][9:0] sum_512;
  logic [       ERR_W-1:0]      total;
  logic [   CNT_ADD_W-1:0]      err_add_r;
  logic                         error_r;

  // INPUT STAGE
  // Words are taken only while the check is enabled and the receive path is out of soft
  // reset. The enable then follows the words from stage to stage, so a word taken before a
  // disable or a soft reset is still checked and updates the lock before both are cleared.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      word_valid_r <= 1'b0;
    end else begin
      enable_r     <= i_enable && !i_srst;
      word_valid_r <= i_valid && i_enable && !i_srst;
    end
  end

  // Data registers load in every cycle and are used only with their valid bit.
  always_ff @(posedge i_clk) begin
    word_r <= i_word;
  end

  // PREDICTION
  always_comb begin
    for (int b = 0; b < CLIENT_W; b++) begin
      predicted[b] = ^(PRBS_ROWS[PRBS_LEN+b] & state_r);
    end
  end

  // LOAD OR CHECK
  // A reload decided in the word stage takes the word that is in this stage in the same
  // cycle, which is the word after the last errored one.
  assign load_word  = word_valid_r && (loading_r || reload);
  assign check_word = word_valid_r && !loading_r && !reload;

  always_comb begin
    loading_nxt = loading_r;
    state_nxt   = state_r;
    if (!enable_r) begin
      loading_nxt = 1'b1;
    end else if (load_word) begin
      loading_nxt = 1'b0;
      state_nxt   = word_r[STATE_LSB+:PRBS_LEN];
    end else if (reload) begin
      loading_nxt = 1'b1;
    end else if (check_word) begin
      state_nxt = predicted[STATE_LSB+:PRBS_LEN];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b1;
      state_r   <= '0;
      check_r   <= 1'b0;
    end else begin
      loading_r <= loading_nxt;
      state_r   <= state_nxt;
      check_r   <= check_word;
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r <= word_r ^ predicted;
  end

  // ERRORED WORDS AND LOCK
  assign errored = |diff_r;
  assign reload  = check_r && errored && (run_r == RUN_W'(RELOAD_WORDS - 1));

  always_comb begin
    run_nxt  = run_r;
    lock_nxt = lock_r;
    if (!check_enable_r) begin
      run_nxt  = '0;
      lock_nxt = 1'b0;
    end else if (check_r) begin
      if (!errored) begin
        run_nxt  = '0;
        lock_nxt = 1'b1;
      end else if (reload) begin
        run_nxt  = '0;
        lock_nxt = 1'b0;
      end else begin
        run_nxt = run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_enable_r <= 1'b0;
      run_r          <= '0;
      lock_r         <= 1'b0;
      lock_loss_r    <= 1'b0;
    end else begin
      check_enable_r <= enable_r;
      run_r          <= run_nxt;
      lock_r         <= lock_nxt;
      lock_loss_r    <= reload && lock_r;
    end
  end

  // GROUP SUMS
  always_comb begin
    for (int i = 0; i < CLIENT_W / 2; i++) sum_2[i] = 2'(diff_r[2*i]) + 2'(diff_r[2*i+1]);
    for (int i = 0; i < CLIENT_W / 4; i++) sum_4[i] = 3'(sum_2[2*i]) + 3'(sum_2[2*i+1]);
    for (int i = 0; i < CLIENT_W / 8; i++) sum_8[i] = 4'(sum_4[2*i]) + 4'(sum_4[2*i+1]);
    for (int i = 0; i < CLIENT_W / 16; i++) sum_16[i] = 5'(sum_8[2*i]) + 5'(sum_8[2*i+1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= check_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_16_r <= sum_16;
  end

  // PART SUMS
  always_comb begin
    for (int i = 0; i < CLIENT_W / 32; i++) sum_32[i] = 6'(sum_16_r[2*i]) + 6'(sum_16_r[2*i+1]);
    for (int i = 0; i < CLIENT_W / 64; i++) sum_64[i] = 7'(sum_32[2*i]) + 7'(sum_32[2*i+1]);
    for (int i = 0; i < CLIENT_W / 128; i++) sum_128[i] = 8'(sum_64[2*i]) + 8'(sum_64[2*i+1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_128_r <= sum_128;
  end

  // TOTAL
  always_comb begin
    for (int i = 0; i < CLIENT_W / 256; i++) sum_256[i] = 9'(sum_128_r[2*i]) + 9'(sum_128_r[2*i+1]);
    for (int i = 0; i < CLIENT_W / 512; i++) sum_512[i] = 10'(sum_256[2*i]) + 10'(sum_256[2*i+1]);
    total = ERR_W'(sum_512[0]) + ERR_W'(sum_512[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_add_r <= '0;
      error_r   <= 1'b0;
    end else begin
      err_add_r <= part_valid_r ? CNT_ADD_W'(total) : '0;
      error_r   <= part_valid_r && (total != '0);
    end
  end

  assign o_err_add   = err_add_r;
  assign o_error     = error_r;
  assign o_lock      = lock_r;
  assign o_lock_loss = lock_loss_r;

  // ASSERTIONS
  // The formatter is kept off below because it splits $past calls over lines.
  // verilog_format: off
`ifndef SYNTHESIS
  a_load_or_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_word && check_word));

  a_reload_from_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reload |-> check_r && errored);

  a_lock_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r && check_enable_r |-> !loading_r);

  a_disable_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enable_r |=> loading_r ##1 !lock_r);

  // The disable covers only the cycles in reset, so a check that reads earlier cycles also
  // requires those cycles to be out of reset.
  a_loss_from_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock_loss && $past(i_rst_n) |-> $past(lock_r) && !lock_r && loading_r == !$past(word_valid_r))
  else $error("loss of lock without a reload from lock");

  a_error_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_err_add) <= CLIENT_W && (o_error == (o_err_add != '0)));

  a_count_from_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(i_rst_n, 2) && $past(i_rst_n, 3) && o_error |-> $past(check_r, 3))
  else $error("errors counted for a word that was not checked");
`endif
  // verilog_format: on

endmodule
