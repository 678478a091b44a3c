// AXI4-Stream client source for the transmit side.
module msn_tb_client_source
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    output logic [CLIENT_W-1:0] o_tdata,
    output logic                o_tvalid,
    input  logic                i_tready
);

  // SETTINGS
  source_mode_e mode = SOURCE_SATURATE;
  bit enable = 1'b0;
  int unsigned gap_percent = 10;
  longint word_limit = 0;  // 0 for no limit
  int rate_step = RATE_STEP;  // words per cycle is rate_step / rate_word
  int rate_word = RATE_WORD;
  bit offer_in_reset = 1'b0;  // keep offering through i_rst_n, as a client with a reset of its own

  // STATE
  bit pending = 1'b0;
  logic [CLIENT_W-1:0] pending_word;
  int credit = 0;
  longint offered = 0;

  // STATISTICS
  longint accepted = 0;  // since the last i_rst_n
  longint segment_accepted = 0;
  longint ready_low_cycles = 0;  // tvalid high, tready low, after the first word of a segment
  longint ready_low_run = 0;
  longint ready_low_run_max = 0;
  longint accept_cycle[$];

  int dump_fd = 0;
  longint cycle = 0;

  // WORD PATTERN
  function automatic logic [CLIENT_W-1:0] make_word(longint index);
    logic [CLIENT_W-1:0] word;
    for (int i = 1; i < CLIENT_W / 32; i++) word[32*i+:32] = $urandom;
    word[31:0] = 32'(index);
    return word;
  endfunction

  function automatic bit may_offer();
    if (!enable) return 1'b0;
    if (word_limit != 0 && offered >= word_limit) return 1'b0;
    case (mode)
      SOURCE_RATE:   return credit >= rate_word;
      SOURCE_RANDOM: return $urandom_range(99) >= gap_percent;
      default:       return 1'b1;
    endcase
  endfunction

  // DUMP CONTROL
  task automatic open_dump(string path);
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) $fatal(1, "client source: cannot open %s", path);
    segment_accepted = 0;
  endtask

  task automatic close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endtask

  task automatic clear_counts();
    accepted = 0;
    ready_low_cycles = 0;
    ready_low_run = 0;
    ready_low_run_max = 0;
  endtask

  function automatic longint accepted_between(longint first_cycle, longint last_cycle);
    longint words;
    words = 0;
    foreach (accept_cycle[i]) begin
      if (accept_cycle[i] >= first_cycle && accept_cycle[i] < last_cycle) words++;
    end
    return words;
  endfunction

  // DRIVER
  always @(posedge i_clk) begin
    cycle++;

    if (o_tvalid && i_tready && i_rst_n) begin
      if (dump_fd != 0) $fdisplay(dump_fd, "%h", o_tdata);
      accepted++;
      segment_accepted++;
      accept_cycle.push_back(cycle);
      pending = 1'b0;
      if (mode == SOURCE_RATE) credit -= rate_word;
    end

    if (o_tvalid && !i_tready && segment_accepted != 0) begin
      ready_low_cycles++;
      ready_low_run++;
      if (ready_low_run > ready_low_run_max) ready_low_run_max = ready_low_run;
    end else begin
      ready_low_run = 0;
    end

    if (enable && mode == SOURCE_RATE) credit += rate_step;

    if (!pending && may_offer()) begin
      pending_word = make_word(offered);
      pending = 1'b1;
      offered++;
    end

    // AXI4-Stream drops tvalid in reset, so the pending word is offered again afterwards
    o_tvalid <= pending && (i_rst_n || offer_in_reset);
    o_tdata  <= pending ? pending_word : '0;
  end

  // ASSERTIONS
  // A word once offered stays unchanged until it is taken. The disable covers only the cycles in
  // reset, and the source drops its word in the cycle after one, so a word stalled in a reset
  // cycle is not followed.
  logic                stalled = 1'b0;
  logic [CLIENT_W-1:0] stalled_word;

  always @(posedge i_clk) begin
    stalled      <= o_tvalid && !i_tready && i_rst_n;
    stalled_word <= o_tdata;
  end

  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stalled |-> o_tvalid && o_tdata == stalled_word)
  else $fatal(1, "client source dropped or changed a word before tready");

endmodule
