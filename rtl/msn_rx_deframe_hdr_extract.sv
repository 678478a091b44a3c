// Picks the 64 coded header bits out of the current and previous line words.
module msn_rx_deframe_hdr_extract
  import msn_pkg::*;
#(
    parameter  int LINE_W   = HD_LINE_W,
    localparam int OFFSET_W = 11,
    localparam int CODE_W   = HDR_W - ALIGN_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_srst,
    input  logic                i_valid,
    input  logic [  LINE_W-1:0] i_data,
    input  logic                i_take,
    input  logic [OFFSET_W-1:0] i_offset,
    input  logic                i_tag,
    output logic                o_valid,
    output logic [  CODE_W-1:0] o_code,
    output logic                o_tag
);

  // Only the previous word tail that a straddling header can reach is kept.
  localparam int TAIL_W = HDR_W - ALIGN_W - 1;
  localparam int SPAN_W = LINE_W + TAIL_W;

  logic [TAIL_W-1:0] tail_r;
  logic [SPAN_W-1:0] window;
  logic [CODE_W-1:0] code_nxt;

  always_ff @(posedge i_clk) begin
    if (i_valid) tail_r <= i_data[LINE_W-1-:TAIL_W];
  end

  always_comb begin
    window   = {i_data, tail_r};
    code_nxt = CODE_W'(window >> i_offset);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) o_valid <= 1'b0;
    else o_valid <= i_valid && i_take;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_take) begin
      o_code <= code_nxt;
      o_tag  <= i_tag;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_offset_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid && i_take |-> int'(i_offset) < LINE_W);
`endif

endmodule
