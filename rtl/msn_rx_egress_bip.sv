// BIP-8 over the payload slots of each block, checked against the next block's overhead.
module msn_rx_egress_bip
  import msn_pkg::*;
#(
    localparam int WORDS = 2,
    localparam int BIP_W = 8,
    localparam int ADD_W = $clog2(BIP_W + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_srst,
    input  logic                           i_valid,
    input  logic                           i_first,
    input  logic                           i_last,
    input  logic                           i_skip,        // no comparison for this block
    input  logic                           i_hdr_err,
    input  logic [BIP_W-1:0]               i_bip,         // overhead field, with the first beat
    input  logic [WORDS-1:0]               i_word_valid,
    input  logic [WORDS-1:0][CLIENT_W-1:0] i_word,
    output logic [ADD_W-1:0]               o_err_add
);

  // Slots start at multiples of eight, so bit b of every slot word falls in parity b mod 8.
  function automatic logic [BIP_W-1:0] fold(logic [CLIENT_W-1:0] word);
    logic [BIP_W-1:0] parity;
    parity = '0;
    for (int i = 0; i < CLIENT_W; i++) parity[i%BIP_W] ^= word[i];
    return parity;
  endfunction

  logic [BIP_W-1:0] beat_parity;
  logic [BIP_W-1:0] acc_r;
  logic [BIP_W-1:0] acc_nxt;
  logic [BIP_W-1:0] previous_r;
  logic             previous_valid_r;
  logic             previous_hdr_err_r;
  logic             compare;
  logic [ADD_W-1:0] err_add_nxt;

  always_comb begin
    beat_parity = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (i_word_valid[w]) beat_parity ^= fold(i_word[w]);
    end
    acc_nxt = beat_parity ^ (i_first ? '0 : acc_r);

    // Skipped after a loss, a drain or a header error on either block.
    compare = i_valid && i_first && !i_skip && !i_hdr_err && previous_valid_r && !previous_hdr_err_r;
    err_add_nxt = compare ? ADD_W'($countones(i_bip ^ previous_r)) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      previous_valid_r   <= 1'b0;
      previous_hdr_err_r <= 1'b0;
      o_err_add          <= '0;
    end else begin
      if (i_valid && i_last) begin
        previous_valid_r   <= 1'b1;
        previous_hdr_err_r <= i_hdr_err;
      end
      o_err_add <= err_add_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) acc_r <= acc_nxt;
    if (i_valid && i_last) previous_r <= acc_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_block_of_two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid |-> !(i_first && i_last));
`endif

endmodule
