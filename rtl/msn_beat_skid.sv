// Two-entry register slice for a beat stream, with registered ready, valid and data.
module msn_beat_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_srst,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             flush;
  logic             accept;
  logic             out_load;
  logic             ready_r;  // skid entry empty
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] skid_data_r;

  assign flush    = !i_rst_n || i_srst;
  assign accept   = i_valid && ready_r;
  assign out_load = !out_valid_r || i_ready;

  // READY
  // o_ready is the skid flag itself, so a sender can use it as a stall enable with no logic in
  // front of its fan-out. It stays high in reset, and every sender is flushed by the same reset.
  assign o_ready  = ready_r;

  always_ff @(posedge i_clk) begin
    if (flush) ready_r <= 1'b1;
    else if (out_load) ready_r <= 1'b1;
    else if (accept) ready_r <= 1'b0;
  end

  // SKID ENTRY
  always_ff @(posedge i_clk) begin
    if (ready_r) skid_data_r <= i_data;
  end

  // OUTPUT ENTRY
  always_ff @(posedge i_clk) begin
    if (flush) out_valid_r <= 1'b0;
    else if (out_load) out_valid_r <= !ready_r || i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (out_load) out_data_r <= ready_r ? i_data : skid_data_r;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] accepted_r;
  logic [31:0] delivered_r;
  logic [31:0] held;

  assign held = 32'(out_valid_r) + 32'(!ready_r);

  always_ff @(posedge i_clk) begin
    if (flush) begin
      accepted_r  <= '0;
      delivered_r <= '0;
    end else begin
      accepted_r  <= accepted_r + 32'(accept);
      delivered_r <= delivered_r + 32'(o_valid && i_ready);
    end
  end

  // verilog_format: off
  a_no_loss_no_duplication :
  assert property (@(posedge i_clk) disable iff (flush) accepted_r == delivered_r + held)
  else $error("beats accepted %0d, delivered %0d, held %0d", accepted_r, delivered_r, held);

  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (flush) !ready_r |-> out_valid_r)
  else $error("skid entry full with the output empty");

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (flush)
    accept && out_load |=> o_valid && o_data == $past(i_data))
  else $error("beat did not reach the output");

  a_skid_capture :
  assert property (@(posedge i_clk) disable iff (flush)
    accept && !out_load |=> !ready_r && skid_data_r == $past(i_data))
  else $error("beat did not reach the skid entry");

  a_skid_release :
  assert property (@(posedge i_clk) disable iff (flush)
    !ready_r && out_load |=> ready_r && o_valid && o_data == $past(skid_data_r))
  else $error("skid beat did not reach the output");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (flush)
    o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("output beat changed while stalled");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (flush)
    i_valid && !o_ready |=> i_valid && $stable(i_data))
  else $error("input beat changed while stalled");
  // verilog_format: on
`endif

endmodule
