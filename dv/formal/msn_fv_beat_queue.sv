// Beat queue followed through two tagged words and a count of the words it holds.
module msn_fv_beat_queue #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 5,
    parameter bit CHECK_STATE = 1'b1,  // assert the state that the induction needs
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_srst,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_ready,
    input  logic             i_tag_a,  // the word written now becomes A
    input  logic             i_tag_b,  // the word written now becomes B, once A is in the queue
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic flush;

  assign flush = !i_rst_n || i_srst;

  // DUT
  msn_frame_beat_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(i_valid),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

  // WORD COUNT
  logic               pop;
  logic [COUNT_W-1:0] count_r;  // words written and not yet popped
  logic [COUNT_W-1:0] landing;  // position of a word written now

  assign pop = o_valid && i_ready;
  assign landing = count_r - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (flush) count_r <= '0;
    else count_r <= count_r + COUNT_W'(i_valid) - COUNT_W'(pop);
  end

  // TAGGED WORDS
  // Each tag keeps its data and the number of words that must leave before it.
  logic               tag_a;
  logic               tag_b;
  logic               a_pending_r;
  logic               b_pending_r;
  logic [COUNT_W-1:0] a_ahead_r;
  logic [COUNT_W-1:0] b_ahead_r;
  logic [  WIDTH-1:0] a_data_r;
  logic [  WIDTH-1:0] b_data_r;
  logic               a_out;
  logic               b_out;

  assign tag_a = i_valid && i_tag_a && !a_pending_r && !b_pending_r;
  assign tag_b = i_valid && i_tag_b && a_pending_r && !b_pending_r;
  assign a_out = a_pending_r && pop && a_ahead_r == '0;
  assign b_out = b_pending_r && pop && b_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      a_pending_r <= 1'b0;
      b_pending_r <= 1'b0;
      a_ahead_r   <= '0;
      b_ahead_r   <= '0;
    end else begin
      if (tag_a) begin
        a_pending_r <= 1'b1;
        a_ahead_r   <= landing;
      end else if (a_out) begin
        a_pending_r <= 1'b0;
      end else if (a_pending_r && pop) begin
        a_ahead_r <= a_ahead_r - 1'b1;
      end

      if (tag_b) begin
        b_pending_r <= 1'b1;
        b_ahead_r   <= landing;
      end else if (b_out) begin
        b_pending_r <= 1'b0;
      end else if (b_pending_r && pop) begin
        b_ahead_r <= b_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_a) a_data_r <= i_data;
    if (tag_b) b_data_r <= i_data;
  end

  // INPUT CONTRACT
  // Pipe: a beat is written only when the queue has room for it after this cycle's pop.
  logic contract_met;

  assign contract_met = !i_valid || pop || int'(count_r) < DEPTH;

  // CHECKS
  logic occupancy_match;  // the queue holds exactly the words in flight
  logic head_present;  // a word is offered whenever one is held
  logic a_in_order;  // A leaves at its place with its data
  logic b_in_order;
  logic b_after_a;  // B never leaves while A is held
  logic tags_consistent;
  logic a_stored;  // A sits in the entry given by its place
  logic b_stored;

  always_comb begin
    occupancy_match = u_queue.count_r == count_r && int'(count_r) <= DEPTH;
    head_present = o_valid == (count_r != '0);
    a_in_order = !a_out || o_data == a_data_r;
    b_in_order = !b_out || o_data == b_data_r;
    b_after_a = !(b_out && a_pending_r);
    tags_consistent = (!a_pending_r || a_ahead_r < count_r) && (!b_pending_r || b_ahead_r < count_r)
        && (!a_pending_r || !b_pending_r || b_ahead_r > a_ahead_r);
    a_stored = 1'b1;
    b_stored = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (a_pending_r && a_ahead_r == COUNT_W'(i)) a_stored = u_queue.entry_r[i] == a_data_r;
      if (b_pending_r && b_ahead_r == COUNT_W'(i)) b_stored = u_queue.entry_r[i] == b_data_r;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (contract_met);
  end

  always_comb begin
    if (started_r) begin
      assert (head_present);
      assert (a_in_order);
      assert (b_in_order);
      assert (b_after_a);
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
      cover (b_out && int'(b_ahead_r) == 0 && count_r == COUNT_W'(1));
      cover (a_out && int'(count_r) == DEPTH && i_valid);
    end
  end
`else
  contract_a :
  assert property (@(posedge i_clk) disable iff (flush) contract_met)
  else $error("beat written into a full queue");

  occupancy_a :
  assert property (@(posedge i_clk) disable iff (flush) occupancy_match && head_present)
  else $error("queue holds %0d words, %0d in flight", u_queue.count_r, count_r);

  stored_a :
  assert property (@(posedge i_clk) disable iff (flush) tags_consistent && a_stored && b_stored);

  a_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush) a_out |-> o_data == a_data_r)
  else $error("A left with %h instead of %h", o_data, a_data_r);

  b_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush) b_out |-> !a_pending_r && o_data == b_data_r)
  else $error("B left out of order or with %h instead of %h", o_data, b_data_r);

  // Whatever is held is offered from the next cycle on, so a word waits only for pops.
  offered_a :
  assert property (@(posedge i_clk) disable iff (flush) i_valid |=> o_valid)
  else $error("written word not offered");
`endif

endmodule
