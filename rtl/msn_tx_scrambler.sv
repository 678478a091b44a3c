// Additive scrambler sequence of one beat as a linear map of the 23-bit state.
module msn_tx_scrambler
  import msn_pkg::*;
#(
    parameter int SEQ_W = 1964
) (
    input  logic [SCR_LEN-1:0] i_state,
    output logic [  SEQ_W-1:0] o_seq
);

  typedef logic [SEQ_W-1:0][SCR_LEN-1:0] seq_rows_t;

  // Row n gives z at offset n from the state bits z_0 .. z_22.
  function automatic seq_rows_t seq_rows();
    seq_rows_t rows;
    for (int n = 0; n < SEQ_W; n++) begin
      if (n < SCR_LEN) rows[n] = SCR_LEN'(1) << n;
      else rows[n] = rows[n-SCR_LEN] ^ rows[n-SCR_TAP];
    end
    return rows;
  endfunction

  localparam seq_rows_t SEQ_ROWS = seq_rows();

  always_comb begin
    for (int n = 0; n < SEQ_W; n++) begin
      o_seq[n] = ^(SEQ_ROWS[n] & i_state);
    end
  end

  // ASSERTIONS
  if (SEQ_W < SCR_LEN) begin : g_size_check
    $error("scrambler sequence shorter than its state");
  end

endmodule
