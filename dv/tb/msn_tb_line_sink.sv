// DSP model of the transmit line: ready patterns, word dump and underrun count.
module msn_tb_line_sink
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_tx_held,  // transmit path in soft reset
    input  logic [HD_LINE_W-1:0] i_data,
    input  logic                 i_valid,
    output logic                 o_ready
);

  // SETTINGS
  ready_mode_e mode = READY_ALWAYS;
  longint      stall_start = 0;
  longint      stall_length = 0;
  int unsigned duty_percent = 100;

  // STATISTICS
  bit          armed = 1'b0;  // a word has moved since the transmit path left reset
  longint      moved = 0;
  longint      segment_moved = 0;
  longint      underruns = 0;  // since the last i_rst_n
  longint      cycle = 0;
  int          dump_fd = 0;

  // CONTROL
  task automatic open_dump(string path);
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) $fatal(1, "line sink: cannot open %s", path);
    segment_moved = 0;
  endtask

  task automatic close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endtask

  task automatic stall(longint length);
    stall_start  = cycle + 1;
    stall_length = length;
    mode         = READY_STALL;
  endtask

  function automatic bit next_ready();
    case (mode)
      READY_HOLD:   return 1'b0;
      READY_STALL:  return !(cycle >= stall_start && cycle < stall_start + stall_length);
      READY_RANDOM: return $urandom_range(99) < duty_percent;
      default:      return 1'b1;
    endcase
  endfunction

  // MODEL
  // Underruns are not counted from the cycle after the soft reset write, although one more word
  // can move in that cycle. Counting starts again with the first word after the release.
  always @(posedge i_clk) begin
    cycle++;

    if (i_valid && o_ready && i_rst_n) begin
      if (dump_fd != 0) $fdisplay(dump_fd, "%h", i_data);
      moved++;
      segment_moved++;
      armed = 1'b1;
    end else if (o_ready && !i_valid && armed && i_rst_n && !i_tx_held) begin
      underruns++;
    end
    if (!i_rst_n || i_tx_held) armed = 1'b0;

    o_ready <= next_ready();
  end

  // ASSERTIONS
  // The line contract still holds in the cycle after the soft reset write, so the check pauses
  // one cycle later than the reset.
  logic                 stalled = 1'b0;
  logic [HD_LINE_W-1:0] stalled_word;
  logic                 held_seen = 1'b0;

  always @(posedge i_clk) begin
    stalled      <= i_valid && !o_ready;
    stalled_word <= i_data;
    held_seen    <= i_tx_held;
  end

  a_line_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (i_tx_held && held_seen))
    stalled |-> i_valid && i_data == stalled_word)
  else $fatal(1, "transmit line word changed or dropped while not taken");

endmodule
