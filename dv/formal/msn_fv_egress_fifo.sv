// Egress FIFO followed through two tagged words, a count of the words it holds and an exit deadline.
module msn_fv_egress_fifo
  import msn_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter bit CHECK_STATE = 1'b1,  // assert the state that the induction needs
    localparam int WORDS = 2,
    localparam int LEVEL_W = $clog2(DEPTH) + 1,
    localparam int COUNT_W = LEVEL_W + 1,
    localparam int ENTRY_W = CLIENT_W + 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_srst,
    input  logic [   WORDS-1:0]               i_write,
    input  logic [   WORDS-1:0][CLIENT_W-1:0] i_word,
    input  logic                              i_tuser,
    input  logic                              i_tag_a,       // a word written now becomes A
    input  logic                              i_tag_a_lane,
    input  logic                              i_tag_b,       // a later word than A becomes B
    input  logic                              i_tag_b_lane,
    output logic                              o_valid,
    output logic [CLIENT_W-1:0]               o_data,
    output logic                              o_tuser,
    output logic [ LEVEL_W-1:0]               o_level
);

  localparam int BANK_ADDR_W = $clog2(DEPTH / WORDS);

  logic flush;

  assign flush = !i_rst_n || i_srst;

  // DUT
  msn_rx_egress_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_write(i_write),
      .i_word (i_word),
      .i_tuser(i_tuser),
      .o_valid(o_valid),
      .o_data (o_data),
      .o_tuser(o_tuser),
      .o_level(o_level)
  );

  // WORD COUNT
  // Every valid output is taken, so o_valid is a word leaving.
  logic [COUNT_W-1:0]              count_r;  // words written and not yet out
  logic [COUNT_W-1:0]              kept;  // words ahead of the first word written now
  logic [        1:0]              write_count;
  logic [  WORDS-1:0][ENTRY_W-1:0] entry;

  always_comb begin
    write_count = 2'(i_write[0]) + 2'(i_write[1]);
    kept = count_r - COUNT_W'(o_valid);
    for (int w = 0; w < WORDS; w++) entry[w] = {i_tuser, i_word[w]};
  end

  always_ff @(posedge i_clk) begin
    if (flush) count_r <= '0;
    else count_r <= kept + COUNT_W'(write_count);
  end

  // TAGGED WORDS
  // A tag keeps its entry, its place among the words still to leave, its FIFO index and the cycles
  // it may still wait. B is a later lane of the same cycle or a word of a later cycle.
  logic               tag_a;
  logic               tag_b;
  logic [COUNT_W-1:0] a_landing;
  logic [COUNT_W-1:0] b_landing;
  logic [LEVEL_W-1:0] a_index;
  logic [LEVEL_W-1:0] b_index;
  logic               a_pending_r;
  logic               b_pending_r;
  logic [COUNT_W-1:0] a_ahead_r;
  logic [COUNT_W-1:0] b_ahead_r;
  logic [LEVEL_W-1:0] a_index_r;
  logic [LEVEL_W-1:0] b_index_r;
  logic [COUNT_W-1:0] a_budget_r;
  logic [COUNT_W-1:0] b_budget_r;
  logic [ENTRY_W-1:0] a_entry_r;
  logic [ENTRY_W-1:0] b_entry_r;
  logic               a_out;
  logic               b_out;

  always_comb begin
    tag_a = i_tag_a && i_write[i_tag_a_lane] && !a_pending_r && !b_pending_r;
    tag_b = i_tag_b && i_write[i_tag_b_lane] && !b_pending_r
        && ((a_pending_r && !tag_a) || (tag_a && !i_tag_a_lane && i_tag_b_lane));
    a_landing = kept + COUNT_W'(i_tag_a_lane && i_write[0]);
    b_landing = kept + COUNT_W'(i_tag_b_lane && i_write[0]);
    a_index = u_fifo.write_ptr_r + LEVEL_W'(i_tag_a_lane && i_write[0]);
    b_index = u_fifo.write_ptr_r + LEVEL_W'(i_tag_b_lane && i_write[0]);
    a_out = a_pending_r && o_valid && a_ahead_r == '0;
    b_out = b_pending_r && o_valid && b_ahead_r == '0;
  end

  always_ff @(posedge i_clk) begin
    if (flush) begin
      a_pending_r <= 1'b0;
      b_pending_r <= 1'b0;
      a_ahead_r   <= '0;
      b_ahead_r   <= '0;
      a_index_r   <= '0;
      b_index_r   <= '0;
      a_budget_r  <= '0;
      b_budget_r  <= '0;
    end else begin
      if (tag_a) begin
        a_pending_r <= 1'b1;
        a_ahead_r   <= a_landing;
        a_index_r   <= a_index;
        a_budget_r  <= a_landing + COUNT_W'(2);
      end else if (a_pending_r) begin
        if (a_out) a_pending_r <= 1'b0;
        if (o_valid) a_ahead_r <= a_ahead_r - 1'b1;
        a_budget_r <= a_budget_r - 1'b1;
      end

      if (tag_b) begin
        b_pending_r <= 1'b1;
        b_ahead_r   <= b_landing;
        b_index_r   <= b_index;
        b_budget_r  <= b_landing + COUNT_W'(2);
      end else if (b_pending_r) begin
        if (b_out) b_pending_r <= 1'b0;
        if (o_valid) b_ahead_r <= b_ahead_r - 1'b1;
        b_budget_r <= b_budget_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_a) a_entry_r <= entry[i_tag_a_lane];
    if (tag_b) b_entry_r <= entry[i_tag_b_lane];
  end

  // INPUT CONTRACT
  // Egress: words are written only while the FIFO has room for them.
  logic contract_met;

  assign contract_met = int'(o_level) + int'(write_count) <= DEPTH;

  // STORED WORDS
  // Whatever is not in the output register or the RAM read register is in the RAM, from the read
  // pointer on.
  logic [ENTRY_W-1:0] out_entry;
  logic [ENTRY_W-1:0] read_entry;
  logic [COUNT_W-1:0] staged;  // words in the two registers after the RAM
  logic               pipe_consistent;

  always_comb begin
    out_entry = {o_tuser, o_data};
    read_entry = u_fifo.bank_read_data[u_fifo.read_bank_r];
    staged = COUNT_W'(o_valid) + COUNT_W'(u_fifo.read_pending_r);
    pipe_consistent = int'(o_level) <= DEPTH && count_r == COUNT_W'(o_level) + staged
        && (!u_fifo.read_pending_r || u_fifo.read_bank_r != u_fifo.read_ptr_r[0]);
  end

  function automatic logic [ENTRY_W-1:0] ram_entry(logic [LEVEL_W-1:0] index);
    logic [ENTRY_W-1:0] value;
    if (index[0]) value = u_fifo.g_bank[1].u_ram.mem[index[1+:BANK_ADDR_W]];
    else value = u_fifo.g_bank[0].u_ram.mem[index[1+:BANK_ADDR_W]];
    return value;
  endfunction

  // A tagged word is found at its place: the output register, the RAM read register with its
  // bank, or the RAM at its index. It can wait two cycles past the RAM words ahead of it.
  function automatic logic tag_stored(logic [COUNT_W-1:0] ahead, logic [LEVEL_W-1:0] index,
                                      logic [COUNT_W-1:0] budget, logic [ENTRY_W-1:0] value);
    logic [LEVEL_W-1:0] offset;  // wraps as the FIFO pointers do
    logic result;
    offset = index - u_fifo.read_ptr_r;
    if (ahead >= count_r) begin
      result = 1'b0;
    end else if (ahead < COUNT_W'(o_valid)) begin
      result = out_entry == value;
    end else if (ahead < staged) begin
      result = read_entry == value && u_fifo.read_bank_r == index[0] && budget >= COUNT_W'(1);
    end else begin
      result = COUNT_W'(offset) == ahead - staged && ram_entry(index) == value &&
          budget >= ahead - staged + COUNT_W'(2);
    end
    return result;
  endfunction

  // CHECKS
  logic held;  // a word leaves only while one is held
  logic a_in_order;  // A leaves at its place with its data and tuser
  logic b_in_order;
  logic b_after_a;  // B never leaves while A is held
  logic a_in_time;  // A leaves by its deadline
  logic b_in_time;
  logic tags_consistent;
  logic a_stored;
  logic b_stored;

  always_comb begin
    held = !o_valid || count_r != '0;
    a_in_order = !a_out || out_entry == a_entry_r;
    b_in_order = !b_out || out_entry == b_entry_r;
    b_after_a = !(b_out && a_pending_r);
    a_in_time = !a_pending_r || a_budget_r != '0 || a_out;
    b_in_time = !b_pending_r || b_budget_r != '0 || b_out;
    tags_consistent = !a_pending_r || !b_pending_r
        || (b_ahead_r > a_ahead_r && b_index_r - a_index_r == LEVEL_W'(b_ahead_r - a_ahead_r));
    a_stored = !a_pending_r || tag_stored(a_ahead_r, a_index_r, a_budget_r, a_entry_r);
    b_stored = !b_pending_r || tag_stored(b_ahead_r, b_index_r, b_budget_r, b_entry_r);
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
      assert (held);
      assert (a_in_order);
      assert (b_in_order);
      assert (b_after_a);
      assert (a_in_time);
      assert (b_in_time);
    end
  end

  // A bounded run without the state assertions shows which property a fault breaks.
  always_comb begin
    if (started_r && CHECK_STATE) begin
      assert (pipe_consistent);
      assert (tags_consistent);
      assert (a_stored);
      assert (b_stored);
    end
  end

  always_comb begin
    if (started_r && !flush) begin
      cover (b_out && b_index_r == a_index_r + 1'b1 && o_level == LEVEL_W'(DEPTH - 1));
      cover (a_out && a_index_r[0] && write_count == 2'd2 && int'(o_level) == DEPTH - 2);
    end
  end
`else
  contract_a :
  assert property (@(posedge i_clk) disable iff (flush) contract_met)
  else $error("words written into a full FIFO");

  held_a :
  assert property (@(posedge i_clk) disable iff (flush) held)
  else $error("word out of an empty FIFO");

  pipe_a :
  assert property (@(posedge i_clk) disable iff (flush) pipe_consistent)
  else $error("FIFO holds %0d words, %0d in flight", o_level, count_r);

  stored_a :
  assert property (@(posedge i_clk) disable iff (flush) tags_consistent && a_stored && b_stored);

  a_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush) a_out |-> out_entry == a_entry_r)
  else $error("A left with the wrong word");

  b_leaves_a :
  assert property (@(posedge i_clk) disable iff (flush)
      b_out |-> !a_pending_r && out_entry == b_entry_r)
  else $error("B left out of order or with the wrong word");

  // A word written with nothing ahead of it leaves three cycles later.
  a_idle_exit_a :
  assert property (@(posedge i_clk) disable iff (flush) tag_a && a_landing == '0 |-> ##3 a_out)
  else $error("A written into an idle FIFO not out three cycles later");

  deadline_a :
  assert property (@(posedge i_clk) disable iff (flush) a_in_time && b_in_time)
  else $error("tagged word still held past its deadline");

  a_bound_a :
  assert property (@(posedge i_clk) disable iff (flush) tag_a |-> ##[1:DEPTH+3] a_out)
  else $error("A held over %0d cycles", DEPTH + 3);
`endif

endmodule
