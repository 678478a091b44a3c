// Beat slice followed through two tagged beats, a count of the beats it holds and its reset.
module msn_fv_beat_skid #(
    parameter int WIDTH = 4,
    parameter bit CHECK_STATE = 1'b1  // assert the state that the induction needs
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_srst,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_ready,
    input  logic             i_tag_a,  // the beat taken now becomes A
    input  logic             i_tag_b,  // the beat taken now becomes B, once A is in the slice
    output logic             o_ready,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic flush;

  assign flush = !i_rst_n || i_srst;

  // DUT
  msn_beat_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  // BEAT COUNT
  logic       accept;
  logic       pop;
  logic [1:0] count_r;  // beats taken and not yet out
  logic [1:0] landing;  // beats ahead of a beat taken now

  assign accept  = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign landing = count_r - 2'(pop);

  always_ff @(posedge i_clk) begin
    if (flush) count_r <= '0;
    else count_r <= landing + 2'(accept);
  end

  // TAGGED BEATS
  // Each tag keeps its data, the number of beats that must leave before it and the number of cycles
  // with the sink ready that it may still wait.
  logic             tag_a;
  logic             tag_b;
  logic             a_pending_r;
  logic             b_pending_r;
  logic [      1:0] a_ahead_r;
  logic [      1:0] b_ahead_r;
  logic [      1:0] a_budget_r;
  logic [      1:0] b_budget_r;
  logic [WIDTH-1:0] a_data_r;
  logic [WIDTH-1:0] b_data_r;
  logic             a_out;
  logic             b_out;

  assign tag_a = accept && i_tag_a && !a_pending_r && !b_pending_r;
  assign tag_b = accept && i_tag_b && a_pending_r && !b_pending_r;
  assign a_out = a_pending_r && pop && a_ahead_r == '0;
  assign b_out = b_pending_r && pop && b_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      a_pending_r <= 1'b0;
      b_pending_r <= 1'b0;
      a_ahead_r   <= '0;
      b_ahead_r   <= '0;
      a_budget_r  <= '0;
      b_budget_r  <= '0;
    end else begin
      if (tag_a) begin
        a_pending_r <= 1'b1;
        a_ahead_r   <= landing;
        a_budget_r  <= landing + 2'd1;
      end else if (a_out) begin
        a_pending_r <= 1'b0;
      end else if (a_pending_r) begin
        a_ahead_r  <= a_ahead_r - 2'(pop);
        a_budget_r <= a_budget_r - 2'(i_ready);
      end

      if (tag_b) begin
        b_pending_r <= 1'b1;
        b_ahead_r   <= landing;
        b_budget_r  <= landing + 2'd1;
      end else if (b_out) begin
        b_pending_r <= 1'b0;
      end else if (b_pending_r) begin
        b_ahead_r  <= b_ahead_r - 2'(pop);
        b_budget_r <= b_budget_r - 2'(i_ready);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_a) a_data_r <= i_data;
    if (tag_b) b_data_r <= i_data;
  end

  // PREVIOUS CYCLE
  logic             flush_r;
  logic             stall_r;  // a beat was offered and not taken
  logic [WIDTH-1:0] stall_data_r;

  always_ff @(posedge i_clk) begin
    flush_r      <= flush;
    stall_r      <= !flush && o_valid && !i_ready;
    stall_data_r <= o_data;
  end

  // CHECKS
  logic head_present;  // a beat is offered exactly while one is held
  logic ready_from_state;  // ready follows the beats held, never this cycle's inputs
  logic a_in_order;  // A leaves at its place with its data
  logic b_in_order;
  logic b_after_a;  // B never leaves while A is held
  logic a_in_time;  // A leaves by its last cycle of budget
  logic b_in_time;
  logic output_held;  // a beat not taken stays on the output unchanged
  logic reset_empty;  // a reset leaves nothing held and the input open
  logic occupancy_match;
  logic tags_consistent;
  logic a_stored;  // A sits in the output entry or, with a beat ahead, in the skid entry
  logic b_stored;

  always_comb begin
    head_present = o_valid == (count_r != '0);
    ready_from_state = o_ready == (count_r != 2'd2);
    a_in_order = !a_out || o_data == a_data_r;
    b_in_order = !b_out || o_data == b_data_r;
    b_after_a = !(b_out && a_pending_r);
    a_in_time = !a_pending_r || a_budget_r != '0;
    b_in_time = !b_pending_r || b_budget_r != '0;
    output_held = !stall_r || (o_valid && o_data == stall_data_r);
    reset_empty = !flush_r || (!o_valid && o_ready);
    occupancy_match = count_r <= 2'd2;
    tags_consistent = (!a_pending_r || (a_ahead_r < count_r && a_budget_r == a_ahead_r + 2'd1))
        && (!b_pending_r || (b_ahead_r < count_r && b_budget_r == b_ahead_r + 2'd1))
        && (!a_pending_r || !b_pending_r || b_ahead_r > a_ahead_r);
    a_stored = !a_pending_r
        || (a_ahead_r == '0 ? o_data == a_data_r : u_skid.skid_data_r == a_data_r);
    b_stored = !b_pending_r
        || (b_ahead_r == '0 ? o_data == b_data_r : u_skid.skid_data_r == b_data_r);
  end

  // PROPERTIES
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  always_comb begin
    if (started_r) begin
      assert (head_present);
      assert (ready_from_state);
      assert (a_in_order);
      assert (b_in_order);
      assert (b_after_a);
      assert (a_in_time);
      assert (b_in_time);
      assert (output_held);
      assert (reset_empty);
    end
  end

  // A bounded run without the state assertions shows which property a fault breaks.
  always_comb begin
    if (started_r && CHECK_STATE) begin
      assert (occupancy_match);
      assert (tags_consistent);
      assert (a_stored);
      assert (b_stored);
    end
  end

  always_comb begin
    if (started_r && !flush) begin
      cover (a_out && b_pending_r && !o_ready && i_valid);
      cover (b_out && accept && b_budget_r == 2'd1 && stall_r);
    end
  end
`else
  // verilog_format: off
  occupancy_a :
  assert property (@(posedge i_clk) disable iff (flush) occupancy_match && head_present)
  else $error("valid %b with %0d beats held", o_valid, count_r);

  ready_a :
  assert property (@(posedge i_clk) disable iff (flush) ready_from_state)
  else $error("ready %b with %0d beats held", o_ready, count_r);

  stored_a :
  assert property (@(posedge i_clk) disable iff (flush) tags_consistent && a_stored && b_stored);

  a_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush) a_out |-> o_data == a_data_r)
  else $error("A left with %h instead of %h", o_data, a_data_r);

  b_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush)
      b_out |-> !a_pending_r && o_data == b_data_r)
  else $error("B left out of order or with %h instead of %h", o_data, b_data_r);

  deadline_a :
  assert property (@(posedge i_clk) disable iff (flush) a_in_time && b_in_time)
  else $error("tagged beat held past its cycles with the sink ready");

  output_held_a :
  assert property (@(posedge i_clk) disable iff (flush)
      o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("output beat changed while stalled");

  reset_a :
  assert property (@(posedge i_clk) flush |=> !o_valid && o_ready)
  else $error("beat held after a reset");

  // A beat taken with nothing ahead of it is offered in the next cycle.
  pass_a :
  assert property (@(posedge i_clk) disable iff (flush)
      accept && landing == '0 |=> o_valid && o_data == $past(i_data))
  else $error("beat taken with nothing ahead not offered in the next cycle");

  ready_fall_a :
  assert property (@(posedge i_clk) disable iff (flush)
      $fell(o_ready) |-> $past(accept && o_valid && !i_ready))
  else $error("ready fell without a beat behind a stalled one");

  ready_rise_a :
  assert property (@(posedge i_clk) disable iff (flush) $rose(o_ready) |-> $past(flush || pop))
  else $error("ready rose without a beat leaving or a reset");
  // verilog_format: on
`endif

endmodule
