// Block queue of the receive latency followed through two tagged blocks and a count of the blocks it holds.
module msn_fv_rx_latency
  import msn_pkg::*;
#(
    parameter int QUEUE = 4,
    parameter int ORDINAL_W = 10,  // client word ordinals of the unit
    parameter bit CHECK_STATE = 1'b1,  // assert the state that the induction needs
    localparam int COUNT_W = $clog2(QUEUE + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_srst,
    input  logic                 i_out_first,
    input  logic [LATENCY_W-1:0] i_out_stamp,
    input  logic                 i_block_out,
    input  logic [   SLOT_W-1:0] i_block_count,
    input  logic                 i_word_out,
    input  logic                 i_tag_a,        // the block queued now becomes A
    input  logic                 i_tag_b,        // the block queued now becomes B, once A is queued
    output logic [LATENCY_W-1:0] o_latency
);

  localparam int OUTSTANDING_W = ORDINAL_W + 1;
  localparam int QUEUE_W = $clog2(QUEUE);

  typedef logic [LATENCY_W-1:0] stamp_t;
  typedef logic [ORDINAL_W-1:0] ordinal_t;

  logic flush;

  assign flush = !i_rst_n || i_srst;

  // DUT
  // The aligner inputs only set the block stamp output, which the queue does not read.
  logic [LATENCY_W-1:0] block_stamp;

  msn_rx_latency #(
      .QUEUE(QUEUE)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst       (i_srst),
      .i_valid      (1'b0),
      .i_frame_start(1'b0),
      .i_frame_pos  ('0),
      .o_block_stamp(block_stamp),
      .i_out_first  (i_out_first),
      .i_out_stamp  (i_out_stamp),
      .i_block_out  (i_block_out),
      .i_block_count(i_block_count),
      .i_word_out   (i_word_out),
      .o_latency    (o_latency)
  );

  // CYCLE COUNT
  stamp_t now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + 1'b1;
  end

  // STAMP OF EACH PARSED BLOCK
  // The stamp registers keep their value through a reset, so a copy is compared only once loaded.
  stamp_t decoded_stamp_r;
  stamp_t parsed_stamp_r;
  logic   decoded_known_r;
  logic   parsed_known_r;
  logic   parsed_r;

  always_ff @(posedge i_clk) begin
    if (i_out_first) decoded_stamp_r <= i_out_stamp;
    if (i_block_out) parsed_stamp_r <= decoded_stamp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoded_known_r <= 1'b0;
      parsed_known_r  <= 1'b0;
    end else begin
      if (i_out_first) decoded_known_r <= 1'b1;
      if (i_block_out) parsed_known_r <= decoded_known_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush) parsed_r <= 1'b0;
    else parsed_r <= i_block_out;
  end

  // CLIENT WORDS
  // A block's first word has the ordinal of the words of all blocks parsed before it.
  ordinal_t                     announced_r;
  ordinal_t                     taken_r;
  logic     [OUTSTANDING_W-1:0] outstanding_r;  // words announced and not yet taken

  always_ff @(posedge i_clk) begin
    if (flush) begin
      announced_r   <= '0;
      taken_r       <= '0;
      outstanding_r <= '0;
    end else begin
      if (parsed_r) announced_r <= announced_r + ORDINAL_W'(i_block_count);
      if (i_word_out) taken_r <= taken_r + 1'b1;
      outstanding_r <= outstanding_r + OUTSTANDING_W'(parsed_r ? i_block_count : '0)
          - OUTSTANDING_W'(i_word_out);
    end
  end

  // BLOCK COUNT
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;  // blocks queued and not yet popped
  logic [COUNT_W-1:0] landing;  // blocks ahead of one queued now

  assign push = parsed_r && i_block_count != '0;
  assign pop = u_dut.pop;
  assign landing = count_r - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (flush) count_r <= '0;
    else count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  // TAGGED BLOCKS
  // Each tag keeps its first word, its stamp and the number of blocks that must pop before it.
  logic                   tag_a;
  logic                   tag_b;
  logic                   a_pending_r;
  logic                   b_pending_r;
  logic     [COUNT_W-1:0] a_ahead_r;
  logic     [COUNT_W-1:0] b_ahead_r;
  ordinal_t               a_first_r;
  ordinal_t               b_first_r;
  stamp_t                 a_stamp_r;
  stamp_t                 b_stamp_r;
  logic                   a_known_r;
  logic                   b_known_r;
  logic                   a_due;  // the first word of A leaves now
  logic                   b_due;
  logic                   a_out;  // A pops now
  logic                   b_out;
  logic                   a_read_r;  // A popped in the last cycle, with a known stamp
  logic                   b_read_r;
  stamp_t                 a_latency_r;
  stamp_t                 b_latency_r;

  assign tag_a = push && i_tag_a && !a_pending_r && !b_pending_r;
  assign tag_b = push && i_tag_b && a_pending_r && !b_pending_r;
  assign a_due = a_pending_r && i_word_out && taken_r == a_first_r;
  assign b_due = b_pending_r && i_word_out && taken_r == b_first_r;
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
    if (tag_a) begin
      a_first_r <= announced_r;
      a_stamp_r <= parsed_stamp_r;
      a_known_r <= parsed_known_r;
    end
    if (tag_b) begin
      b_first_r <= announced_r;
      b_stamp_r <= parsed_stamp_r;
      b_known_r <= parsed_known_r;
    end
    a_latency_r <= now_r - a_stamp_r;
    b_latency_r <= now_r - b_stamp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_read_r <= 1'b0;
      b_read_r <= 1'b0;
    end else begin
      a_read_r <= a_out && a_known_r;
      b_read_r <= b_out && b_known_r;
    end
  end

  // INPUT CONTRACT
  // A block with words is parsed only while a queue entry is free or the head pops, the
  // egress sends only words that parsed blocks announced, and it holds far fewer words than the
  // ordinals count.
  logic contract_met;

  assign contract_met = (!push || int'(count_r) < QUEUE || pop) && (!i_word_out || outstanding_r != '0)
      && (!parsed_r || int'(outstanding_r) + int'(i_block_count) < 2 ** ORDINAL_W);

  // CHECKS
  logic a_in_order;  // A pops exactly when its first word leaves
  logic b_in_order;
  logic a_latency;  // and the register then reads its latency
  logic b_latency;
  logic b_after_a;  // B never pops while A is queued
  logic pop_held;  // a pop takes a queued block
  logic counters_match;
  logic queue_match;  // queued blocks fill the ring from the head, in word order
  logic tags_consistent;
  logic a_stored;  // A sits in the entry given by its place
  logic b_stored;

  always_comb begin
    logic     [QUEUE_W-1:0] slot;
    ordinal_t               distance;
    ordinal_t               previous;

    a_in_order = a_due == a_out;
    b_in_order = b_due == b_out;
    a_latency = !a_read_r || o_latency == a_latency_r;
    b_latency = !b_read_r || o_latency == b_latency_r;
    b_after_a = !(b_out && a_pending_r);
    pop_held = !pop || count_r != '0;

    counters_match = u_dut.now_r == now_r && u_dut.parsed_r == parsed_r && u_dut.announced_r == announced_r
        && u_dut.taken_r == taken_r && ORDINAL_W'(outstanding_r) == announced_r - taken_r
        && int'(outstanding_r) < 2 ** ORDINAL_W && int'(count_r) <= QUEUE
        && u_dut.tail_r == u_dut.head_r + QUEUE_W'(count_r)
        && (!decoded_known_r || u_dut.decoded_stamp_r == decoded_stamp_r)
        && (!parsed_known_r || u_dut.parsed_stamp_r == parsed_stamp_r);

    queue_match = 1'b1;
    previous = '0;
    for (int i = 0; i < QUEUE; i++) begin
      slot = u_dut.head_r + QUEUE_W'(i);
      distance = u_dut.queue_r[slot].first_word - taken_r;
      if (u_dut.queue_valid_r[slot] != (i < int'(count_r))) queue_match = 1'b0;
      if (i < int'(count_r)) begin
        if (OUTSTANDING_W'(distance) >= outstanding_r) queue_match = 1'b0;
        if (i > 0 && distance <= previous) queue_match = 1'b0;
      end
      previous = distance;
    end

    tags_consistent = (!a_pending_r || a_ahead_r < count_r) && (!b_pending_r || b_ahead_r < count_r)
        && (!a_pending_r || !b_pending_r || b_ahead_r > a_ahead_r);

    a_stored = 1'b1;
    b_stored = 1'b1;
    if (a_pending_r) begin
      slot = u_dut.head_r + QUEUE_W'(a_ahead_r);
      a_stored = u_dut.queue_r[slot].first_word == a_first_r
          && (!a_known_r || u_dut.queue_r[slot].stamp == a_stamp_r);
    end
    if (b_pending_r) begin
      slot = u_dut.head_r + QUEUE_W'(b_ahead_r);
      b_stored = u_dut.queue_r[slot].first_word == b_first_r
          && (!b_known_r || u_dut.queue_r[slot].stamp == b_stamp_r);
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
      assert (a_in_order);
      assert (b_in_order);
      assert (a_latency);
      assert (b_latency);
      assert (b_after_a);
      assert (pop_held);
    end
  end

  // A bounded run without the state assertions shows which property a fault breaks.
  always_comb begin
    if (started_r && CHECK_STATE) begin
      assert (counters_match);
      assert (queue_match);
      assert (tags_consistent);
      assert (a_stored);
      assert (b_stored);
    end
  end

  always_comb begin
    if (started_r && !flush) begin
      cover (a_out && int'(count_r) == QUEUE && i_block_out);
      cover (b_read_r && a_known_r && !a_pending_r && count_r == '0);
    end
  end
`else
  contract_a :
  assert property (@(posedge i_clk) disable iff (flush) contract_met)
  else $error("input contract broken");

  state_a :
  assert property (@(posedge i_clk) disable iff (flush)
                   counters_match && queue_match && tags_consistent && a_stored && b_stored)
  else $error("queue state out of step with %0d queued blocks", count_r);

  pop_a :
  assert property (@(posedge i_clk) disable iff (flush) pop |-> count_r != '0)
  else $error("pop of an empty queue");

  a_pops_a :
  assert property (@(posedge i_clk) disable iff (flush) a_due |-> pop && a_ahead_r == '0)
  else $error("first word %0d of A left without its pop, %0d blocks ahead", a_first_r, a_ahead_r);

  a_early_a :
  assert property (@(posedge i_clk) disable iff (flush) a_out |-> i_word_out && taken_r == a_first_r)
  else $error("A popped at word %0d instead of %0d", taken_r, a_first_r);

  b_pops_a :
  assert property (@(posedge i_clk) disable iff (flush) b_due |-> pop && b_ahead_r == '0 && !a_pending_r)
  else $error("first word %0d of B left without its pop, %0d blocks ahead", b_first_r, b_ahead_r);

  b_early_a :
  assert property (@(posedge i_clk) disable iff (flush) b_out |-> i_word_out && taken_r == b_first_r)
  else $error("B popped at word %0d instead of %0d", taken_r, b_first_r);

  // The register reads the latency of a block in the cycle after its first word.
  a_latency_a :
  assert property (@(posedge i_clk) disable iff (flush) a_out && a_known_r |=> o_latency == $past(
      now_r - a_stamp_r
  ))
  else $error("latency %0d read for A", o_latency);

  b_latency_a :
  assert property (@(posedge i_clk) disable iff (flush) b_out && b_known_r |=> o_latency == $past(
      now_r - b_stamp_r
  ))
  else $error("latency %0d read for B", o_latency);
`endif

endmodule
