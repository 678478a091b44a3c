// Transmit ingress followed through two tagged client words, a count of the words it holds and its waits.
module msn_fv_tx_ingress
  import msn_pkg::*;
#(
    parameter bit CHECK_STATE = 1'b1  // assert the state that the induction needs
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_srst,
    input  logic [    CLIENT_W-1:0]               i_tx_tdata,
    input  logic                                  i_tx_tvalid,
    input  logic [             1:0]               i_pop,
    input  logic                                  i_tag_a,       // the word taken now becomes A
    input  logic                                  i_tag_b,       // the word taken now becomes B
    output logic                                  o_tx_tready,
    output logic [FIFO_LEVEL_W-1:0]               o_level,
    output logic [             1:0]               o_head_valid,
    output logic [             1:0][CLIENT_W-1:0] o_head_data
);

  // Sizes of the unit, which has no parameters.
  localparam int DEPTH = 512;
  localparam int FREE_MIN = 8;
  localparam int QUEUE_DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int BANK_ADDR_W = $clog2(DEPTH / 2);
  localparam int COUNT_W = FIFO_LEVEL_W;
  localparam int HEAD_WAIT = 4;  // cycles from a word's level count to its head

  logic flush;

  assign flush = !i_rst_n || i_srst;

  // DUT
  logic word_taken;

  msn_tx_ingress u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_srst      (i_srst),
      .i_tx_tdata  (i_tx_tdata),
      .i_tx_tvalid (i_tx_tvalid),
      .o_tx_tready (o_tx_tready),
      .o_level     (o_level),
      .o_head_valid(o_head_valid),
      .o_head_data (o_head_data),
      .i_pop       (i_pop),
      .o_word_taken(word_taken)
  );

  // WORD COUNT
  logic               accept;
  logic [COUNT_W-1:0] count_r;  // words taken and not yet popped
  logic [COUNT_W-1:0] kept;  // words ahead of a word taken now

  assign accept = i_tx_tvalid && o_tx_tready;
  assign kept   = count_r - COUNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (flush) count_r <= '0;
    else count_r <= kept + COUNT_W'(accept);
  end

  // TAGGED WORDS
  // A tag keeps its word, the words that must leave before it and the bank index the word will
  // take, which is the write pointer after the word in the input register.
  logic                tag_a;
  logic                tag_b;
  logic [   PTR_W-1:0] landing_index;
  logic                a_pending_r;
  logic                b_pending_r;
  logic [ COUNT_W-1:0] a_ahead_r;
  logic [ COUNT_W-1:0] b_ahead_r;
  logic [   PTR_W-1:0] a_index_r;
  logic [   PTR_W-1:0] b_index_r;
  logic [CLIENT_W-1:0] a_data_r;
  logic [CLIENT_W-1:0] b_data_r;
  logic                a_out;
  logic                b_out;

  always_comb begin
    tag_a = accept && i_tag_a && !a_pending_r && !b_pending_r;
    tag_b = accept && i_tag_b && a_pending_r && !b_pending_r;
    landing_index = u_ingress.wr_ptr_r + PTR_W'(u_ingress.in_valid_r);
    a_out = a_pending_r && a_ahead_r < COUNT_W'(i_pop);
    b_out = b_pending_r && b_ahead_r < COUNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      a_pending_r <= 1'b0;
      b_pending_r <= 1'b0;
      a_ahead_r   <= '0;
      b_ahead_r   <= '0;
      a_index_r   <= '0;
      b_index_r   <= '0;
    end else begin
      if (tag_a) begin
        a_pending_r <= 1'b1;
        a_ahead_r   <= kept;
        a_index_r   <= landing_index;
      end else if (a_out) begin
        a_pending_r <= 1'b0;
      end else if (a_pending_r) begin
        a_ahead_r <= a_ahead_r - COUNT_W'(i_pop);
      end

      if (tag_b) begin
        b_pending_r <= 1'b1;
        b_ahead_r   <= kept;
        b_index_r   <= landing_index;
      end else if (b_out) begin
        b_pending_r <= 1'b0;
      end else if (b_pending_r) begin
        b_ahead_r <= b_ahead_r - COUNT_W'(i_pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_a) a_data_r <= i_tx_tdata;
    if (tag_b) b_data_r <= i_tx_tdata;
  end

  // HEAD WAIT
  // Cycles in a row that the unit has held a word without offering one.
  logic       starved;
  logic [2:0] wait_r;

  assign starved = count_r != '0 && !o_head_valid[0];

  always_ff @(posedge i_clk) begin
    if (flush || !starved) wait_r <= '0;
    else if (wait_r != '1) wait_r <= wait_r + 1'b1;
  end

  // INPUT CONTRACT
  // Framer: it pops no more words than the heads offer, and the second only with the first.
  logic contract_met;

  assign contract_met = int'(i_pop) <= int'(o_head_valid[0]) + int'(o_head_valid[1]);

  // PIPELINE STATE
  // From the oldest word: prefetch queue, bank registers, bank outputs, banks and the input
  // register. The pipeline's own bookkeeping is stated so that the induction starts from a
  // state the unit can reach.
  logic [PTR_W-1:0] queued;  // words in the queue, bank registers and bank outputs
  logic [PTR_W-1:0] ram_count;
  logic [PTR_W-1:0] read_start;  // index of the oldest word at the bank outputs
  logic [PTR_W-1:0] fetch_start;
  logic             pipe_consistent;

  always_comb begin
    ram_count = u_ingress.ram_count;
    queued = PTR_W'(u_ingress.queue_count_r) + PTR_W'(u_ingress.fetch_count_r)
        + PTR_W'(u_ingress.read_count_r);
    read_start = u_ingress.rd_ptr_r - PTR_W'(u_ingress.read_count_r);
    fetch_start = read_start - PTR_W'(u_ingress.fetch_count_r);

    pipe_consistent = count_r == o_level
        && 32'(o_level) == 32'(u_ingress.in_valid_r) + 32'(ram_count) + 32'(queued)
        && 32'(ram_count) <= DEPTH && 32'(queued) <= QUEUE_DEPTH
        && u_ingress.read_count_r != 2'd3 && u_ingress.fetch_count_r != 2'd3
        && u_ingress.head_valid_r == {u_ingress.queue_count_r >= 2, u_ingress.queue_count_r != '0}
        && u_ingress.read_first_r == read_start[0]
        && u_ingress.fetch_first_r == fetch_start[0];
    for (int b = 0; b < 2; b++) begin
      if (u_ingress.read_count_r == 2'd2) pipe_consistent &= u_ingress.read_en_r[b];
      if (u_ingress.read_count_r == 2'd1 && read_start[0] == 1'(b)) begin
        pipe_consistent &= u_ingress.read_en_r[b];
      end
    end
  end

  // A word at place k is found in the stage that holds place k. Its bank index is k places after
  // the oldest word of the bank registers' stream, which takes wrap and the queue into account.
  function automatic logic [CLIENT_W-1:0] ram_word(logic [PTR_W-1:0] index);
    logic [CLIENT_W-1:0] value;
    if (index[0]) value = u_ingress.g_bank[1].u_ram.mem[index[1+:BANK_ADDR_W]];
    else value = u_ingress.g_bank[0].u_ram.mem[index[1+:BANK_ADDR_W]];
    return value;
  endfunction

  function automatic logic tag_stored(logic [COUNT_W-1:0] ahead, logic [PTR_W-1:0] index,
                                      logic [CLIENT_W-1:0] value);
    logic [PTR_W-1:0] place;
    logic [PTR_W-1:0] offset;  // wraps as the bank pointers do
    logic [PTR_W-1:0] queue_count;
    logic [PTR_W-1:0] fetch_end;
    logic [PTR_W-1:0] read_end;
    logic result;
    place = PTR_W'(ahead);
    offset = index - u_ingress.rd_ptr_r + queued;
    queue_count = PTR_W'(u_ingress.queue_count_r);
    fetch_end = queue_count + PTR_W'(u_ingress.fetch_count_r);
    read_end = queued;
    if (ahead >= count_r) begin
      result = 1'b0;
    end else if (place < queue_count) begin
      result = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (place == PTR_W'(i)) result = offset == place && u_ingress.queue_r[i] == value;
      end
    end else if (place < fetch_end) begin
      result = offset == place && u_ingress.fetch_data_r[index[0]] == value;
    end else if (place < read_end) begin
      result = offset == place && u_ingress.bank_rd_data[index[0]] == value;
    end else if (place < read_end + ram_count) begin
      result = offset == place && ram_word(index) == value;
    end else begin
      result = offset == place && u_ingress.in_valid_r && u_ingress.in_data_r == value;
    end
    return result;
  endfunction

  // Where the oldest word is tells how long the heads can still stay empty.
  logic wait_consistent;

  always_comb begin
    if (!starved) wait_consistent = 1'b1;
    else if (u_ingress.fetch_count_r != '0) wait_consistent = wait_r <= 3'd3;
    else if (u_ingress.read_count_r != '0) wait_consistent = wait_r <= 3'd2;
    else if (ram_count != '0) wait_consistent = wait_r <= 3'd1;
    else wait_consistent = wait_r == 3'd0;
  end

  // CHECKS
  logic a_in_order;  // A leaves at its place with its data
  logic b_in_order;
  logic b_after_a;  // B never leaves while A stays
  logic heads_held;  // heads are offered only for words held
  logic head_in_time;  // a held word reaches the heads within HEAD_WAIT cycles
  logic ready_while_room;  // words are taken while the level leaves FREE_MIN entries free
  logic tags_consistent;
  logic a_stored;
  logic b_stored;

  always_comb begin
    a_in_order = !a_out || o_head_data[a_ahead_r[0]] == a_data_r;
    b_in_order = !b_out || o_head_data[b_ahead_r[0]] == b_data_r;
    b_after_a = !(b_out && a_pending_r && !a_out);
    heads_held = int'(o_head_valid[0]) + int'(o_head_valid[1]) <= int'(count_r)
        && (o_head_valid[0] || !o_head_valid[1]);
    head_in_time = int'(wait_r) <= HEAD_WAIT;
    ready_while_room = flush || o_tx_tready == (o_level <= FIFO_LEVEL_W'(DEPTH - FREE_MIN));
    tags_consistent = !a_pending_r || !b_pending_r
        || (b_ahead_r > a_ahead_r && b_index_r - a_index_r == PTR_W'(b_ahead_r - a_ahead_r));
    a_stored = !a_pending_r || tag_stored(a_ahead_r, a_index_r, a_data_r);
    b_stored = !b_pending_r || tag_stored(b_ahead_r, b_index_r, b_data_r);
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
      assert (b_after_a);
      assert (heads_held);
      assert (head_in_time);
      assert (ready_while_room);
    end
  end

  // A bounded run without the state assertions shows which property a fault breaks.
  always_comb begin
    if (started_r && CHECK_STATE) begin
      assert (pipe_consistent);
      assert (wait_consistent);
      assert (tags_consistent);
      assert (a_stored);
      assert (b_stored);
    end
  end

  always_comb begin
    if (started_r && !flush) begin
      cover (a_out && b_out);
      cover (b_out && b_ahead_r == COUNT_W'(1) && o_level == FIFO_LEVEL_W'(3));
    end
  end
`else
  contract_a :
  assert property (@(posedge i_clk) disable iff (flush) contract_met)
  else $error("pop of %0d with heads %b", i_pop, o_head_valid);

  pipe_a :
  assert property (@(posedge i_clk) disable iff (flush) pipe_consistent && wait_consistent)
  else $error("level %0d with %0d words in flight", o_level, count_r);

  stored_a :
  assert property (@(posedge i_clk) disable iff (flush) tags_consistent && a_stored && b_stored);

  heads_held_a :
  assert property (@(posedge i_clk) disable iff (flush) heads_held)
  else $error("heads %b offered with %0d words held", o_head_valid, count_r);

  a_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush)
      a_out |-> o_head_data[a_ahead_r[0]] == a_data_r)
  else $error("A left with the wrong word");

  b_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush)
      b_out |-> (!a_pending_r || a_out) && o_head_data[b_ahead_r[0]] == b_data_r)
  else $error("B left out of order or with the wrong word");

  // A word taken into an empty unit is offered five cycles later.
  first_word_a :
  assert property (@(posedge i_clk) disable iff (flush)
      accept && count_r == '0 && i_pop == '0 |-> ##5 o_head_valid[0])
  else $error("word taken into an empty unit not offered five cycles later");

  head_wait_a :
  assert property (@(posedge i_clk) disable iff (flush) head_in_time)
  else $error("word held %0d cycles without a head", wait_r);

  ready_a :
  assert property (@(posedge i_clk) disable iff (flush) ready_while_room)
  else $error("ready %b at level %0d", o_tx_tready, o_level);
`endif

endmodule
