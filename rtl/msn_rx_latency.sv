// Receive latency from the first line bit of a block to its first client word.
module msn_rx_latency
  import msn_pkg::*;
#(
    parameter int QUEUE  = 4,         // blocks with words in the egress at once
    parameter int LINE_W = HD_LINE_W  // frame positions per line word (SD: samples)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // ALIGNER
    input  logic                  i_valid,
    input  logic                  i_frame_start,
    input  logic [LINE_POS_W-1:0] i_frame_pos,
    output logic [ LATENCY_W-1:0] o_block_stamp,  // line cycle of the arriving block's first bit

    // DECODER OUTPUT
    input logic                 i_out_first,
    input logic [LATENCY_W-1:0] i_out_stamp,

    // EGRESS
    input logic              i_block_out,    // overhead of a block parsed
    input logic [SLOT_W-1:0] i_block_count,  // its payload count, one cycle after i_block_out
    input logic              i_word_out,

    output logic [LATENCY_W-1:0] o_latency
);

  localparam int ALIGN_LATENCY = 5;  // line word to the aligner output
  localparam int ORDINAL_W = 10;  // client words, wraps well past the egress FIFO depth
  localparam int QUEUE_W = $clog2(QUEUE);

  typedef logic [LATENCY_W-1:0] stamp_t;
  typedef logic [ORDINAL_W-1:0] ordinal_t;

  typedef struct packed {
    ordinal_t first_word;
    stamp_t   stamp;
  } entry_t;

  // CYCLE COUNT
  stamp_t now_r;
  stamp_t line_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + 1'b1;
  end

  assign line_now = now_r - stamp_t'(ALIGN_LATENCY);

  // BLOCK START ON THE LINE
  // The block follows the 128 header bits, so it starts in the next line word when the header
  // ends the frame start word.
  logic   straddle;
  logic   straddle_r;
  stamp_t block_stamp_r;

  assign straddle = int'(i_frame_pos) + HDR_W >= LINE_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      straddle_r <= 1'b0;
    end else if (i_frame_start) begin
      straddle_r <= straddle;
    end else if (i_valid) begin
      straddle_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_start ? !straddle : i_valid && straddle_r) block_stamp_r <= line_now;
  end

  assign o_block_stamp = block_stamp_r;

  // DECODER TO EGRESS
  // Blocks leave the decoder a frame period apart, far more than the egress takes to parse the
  // overhead, so one stamp is held on each side of the descrambler.
  stamp_t decoded_stamp_r;
  stamp_t parsed_stamp_r;
  logic   parsed_r;

  always_ff @(posedge i_clk) begin
    if (i_out_first) decoded_stamp_r <= i_out_stamp;
    if (i_block_out) parsed_stamp_r <= decoded_stamp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) parsed_r <= 1'b0;
    else parsed_r <= i_block_out;
  end

  // FIRST WORD OF EACH BLOCK
  // Client words leave in order, so the first word of a block is found by its ordinal.
  entry_t   [  QUEUE-1:0] queue_r;
  logic     [  QUEUE-1:0] queue_valid_r;
  logic     [QUEUE_W-1:0] head_r;
  logic     [QUEUE_W-1:0] tail_r;
  ordinal_t               announced_r;  // words of the parsed blocks
  ordinal_t               taken_r;  // words at the client port
  logic                   push;
  logic                   pop;

  assign push = parsed_r && i_block_count != '0;
  assign pop  = i_word_out && queue_valid_r[head_r] && queue_r[head_r].first_word == taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      queue_valid_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      announced_r <= '0;
      taken_r <= '0;
    end else begin
      if (parsed_r) announced_r <= announced_r + ORDINAL_W'(i_block_count);
      if (i_word_out) taken_r <= taken_r + 1'b1;
      // A push into a full ring lands in the entry that pops in the same cycle, so the pop
      // clears its flag first.
      if (pop) begin
        queue_valid_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (push) begin
        queue_valid_r[tail_r] <= 1'b1;
        tail_r <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) queue_r[tail_r] <= '{first_word: announced_r, stamp: parsed_stamp_r};
  end

  // REGISTER VALUE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_latency <= '0;
    else if (pop) o_latency <= now_r - queue_r[head_r].stamp;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   push |-> !queue_valid_r[tail_r] || pop && tail_r == head_r)
  else $error("more than %0d blocks wait for their first client word", QUEUE);

  a_words_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_word_out |-> taken_r != announced_r)
  else $error("client word beyond the payload counts of the parsed blocks");
`endif

endmodule
