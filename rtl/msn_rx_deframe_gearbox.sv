// Receive gearbox from line words to block beats, with a word delay that covers header decoding.
module msn_rx_deframe_gearbox
  import msn_pkg::*;
#(
    parameter  int DELAY   = 2,
    parameter  int LINE_W  = HD_LINE_W,
    parameter  int PLANES  = 1,          // bit planes moved side by side under one control
    localparam int SHIFT_W = 11
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_srst,
    input  logic                             i_valid,
    input  logic   [ PLANES-1:0][LINE_W-1:0] i_data,
    input  logic   [SHIFT_W-1:0]             i_shift,
    input  logic                             i_restart,
    input  logic                             i_beat,
    input  logic                             i_header,
    input  m_sel_e                           i_m_sel,
    input  logic   [  ROW_W-1:0]             i_row,
    input  logic                             i_first,
    input  logic                             i_last,
    input  logic                             i_tag,
    output logic                             o_valid,
    output logic   [ PLANES-1:0][BEAT_W-1:0] o_data,
    output m_sel_e                           o_m_sel,
    output logic   [  ROW_W-1:0]             o_row,
    output logic                             o_first,
    output logic                             o_last,
    output logic                             o_tag
);

  localparam int COARSE_STEP_W = 7;  // the first stage moves by multiples of 128 bits
  localparam int COARSE_W = LINE_W + (1 << SHIFT_W) - (1 << COARSE_STEP_W);
  localparam int ASSEMBLY_W = LINE_W + (1 << SHIFT_W) - 1;
  localparam int ACC_W = BEAT_W;
  localparam int CONSUME_MAX = BEAT_W + HDR_W;
  localparam int MERGED_W = CONSUME_MAX + ACC_W;

  localparam int BITS_256 = mode_beat_bits(M_256);
  localparam int BITS_320 = mode_beat_bits(M_320);
  localparam int BITS_384 = mode_beat_bits(M_384);
  localparam int BITS_448 = mode_beat_bits(M_448);
  localparam int BITS_512 = mode_beat_bits(M_512);

  typedef struct packed {
    logic             restart;
    logic             beat;
    logic             header;
    m_sel_e           m_sel;
    logic [ROW_W-1:0] row;
    logic             first;
    logic             last;
    logic             tag;
  } step_t;

  // WORD DELAY
  logic  [DELAY-1:0]                          delay_valid_r;
  step_t [DELAY-1:0]                          delay_step_r;
  logic  [DELAY-1:0][SHIFT_W-1:0]             delay_shift_r;
  logic  [DELAY-1:0][ PLANES-1:0][LINE_W-1:0] delay_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) delay_valid_r <= '0;
    else delay_valid_r <= {delay_valid_r[DELAY-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    delay_step_r[0] <= '{
        restart: i_restart,
        beat: i_beat,
        header: i_header,
        m_sel: i_m_sel,
        row: i_row,
        first: i_first,
        last: i_last,
        tag: i_tag
    };
    delay_shift_r[0] <= i_shift;
    delay_data_r[0] <= i_data;
    for (int i = 1; i < DELAY; i++) begin
      delay_step_r[i]  <= delay_step_r[i-1];
      delay_shift_r[i] <= delay_shift_r[i-1];
      delay_data_r[i]  <= delay_data_r[i-1];
    end
  end

  logic                delayed_valid;
  step_t               delayed_step;
  logic  [SHIFT_W-1:0] delayed_shift;

  always_comb begin
    delayed_valid = delay_valid_r[DELAY-1];
    delayed_step  = delay_step_r[DELAY-1];
    delayed_shift = delay_shift_r[DELAY-1];
  end

  // COARSE SHIFT
  logic                                    coarse_valid_r;
  step_t                                   coarse_step_r;
  logic  [COARSE_STEP_W-1:0]               coarse_fine_shift_r;
  logic  [       PLANES-1:0][COARSE_W-1:0] coarse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) coarse_valid_r <= 1'b0;
    else coarse_valid_r <= delayed_valid;
  end

  always_ff @(posedge i_clk) begin
    coarse_step_r <= delayed_step;
    coarse_fine_shift_r <= delayed_shift[COARSE_STEP_W-1:0];
    for (int p = 0; p < PLANES; p++) begin
      coarse_r[p] <= COARSE_W'(delay_data_r[DELAY-1][p])
          << {delayed_shift[SHIFT_W-1:COARSE_STEP_W], COARSE_STEP_W'(0)};
    end
  end

  // FINE SHIFT
  logic                               fine_valid_r;
  step_t                              fine_step_r;
  logic  [PLANES-1:0][ASSEMBLY_W-1:0] fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) fine_valid_r <= 1'b0;
    else fine_valid_r <= coarse_valid_r;
  end

  always_ff @(posedge i_clk) begin
    fine_step_r <= coarse_step_r;
    for (int p = 0; p < PLANES; p++) begin
      fine_r[p] <= ASSEMBLY_W'(coarse_r[p]) << coarse_fine_shift_r;
    end
  end

  // CONSUMED BITS
  typedef enum logic [2:0] {
    CONSUME_NONE,
    CONSUME_HEADER,
    CONSUME_LINE,
    CONSUME_LINE_HEADER,
    CONSUME_BEAT,
    CONSUME_BEAT_HEADER
  } consume_e;

  consume_e              consume;
  logic     [BEAT_W-1:0] beat_mask;

  always_comb begin
    unique case ({
      fine_step_r.restart, fine_step_r.beat, fine_step_r.header
    })
      3'b001:  consume = CONSUME_HEADER;
      3'b100:  consume = CONSUME_LINE;
      3'b101:  consume = CONSUME_LINE_HEADER;
      3'b010:  consume = CONSUME_BEAT;
      3'b011:  consume = CONSUME_BEAT_HEADER;
      default: consume = CONSUME_NONE;
    endcase

    unique case (fine_step_r.m_sel)
      M_320:   beat_mask = {{(BEAT_W - BITS_320) {1'b0}}, {BITS_320{1'b1}}};
      M_384:   beat_mask = {{(BEAT_W - BITS_384) {1'b0}}, {BITS_384{1'b1}}};
      M_448:   beat_mask = {{(BEAT_W - BITS_448) {1'b0}}, {BITS_448{1'b1}}};
      default: beat_mask = '1;
    endcase
  end

  // MERGE AND CONSUME PER PLANE
  // A restart drops what the window held, because the bits before it belong to no frame.
  logic [PLANES-1:0][   ACC_W-1:0] acc_r;
  logic [PLANES-1:0][   ACC_W-1:0] acc_nxt;
  logic [PLANES-1:0][MERGED_W-1:0] merged;

  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      merged[p] = MERGED_W'(fine_r[p]) | MERGED_W'(fine_step_r.restart ? '0 : acc_r[p]);

      unique case (consume)
        CONSUME_HEADER:      acc_nxt[p] = merged[p][HDR_W+:ACC_W];
        CONSUME_LINE:        acc_nxt[p] = merged[p][LINE_W+:ACC_W];
        CONSUME_LINE_HEADER: acc_nxt[p] = merged[p][LINE_W+HDR_W+:ACC_W];
        CONSUME_BEAT: begin
          unique case (fine_step_r.m_sel)
            M_320:   acc_nxt[p] = merged[p][BITS_320+:ACC_W];
            M_384:   acc_nxt[p] = merged[p][BITS_384+:ACC_W];
            M_448:   acc_nxt[p] = merged[p][BITS_448+:ACC_W];
            default: acc_nxt[p] = merged[p][BITS_512+:ACC_W];
          endcase
        end
        CONSUME_BEAT_HEADER: begin
          unique case (fine_step_r.m_sel)
            M_320:   acc_nxt[p] = merged[p][BITS_320+HDR_W+:ACC_W];
            M_384:   acc_nxt[p] = merged[p][BITS_384+HDR_W+:ACC_W];
            M_448:   acc_nxt[p] = merged[p][BITS_448+HDR_W+:ACC_W];
            default: acc_nxt[p] = merged[p][BITS_512+HDR_W+:ACC_W];
          endcase
        end
        default:             acc_nxt[p] = merged[p][ACC_W-1:0];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_valid_r) acc_r <= acc_nxt;
  end

  // BEAT OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) o_valid <= 1'b0;
    else o_valid <= fine_valid_r && fine_step_r.beat;
  end

  always_ff @(posedge i_clk) begin
    if (fine_valid_r && fine_step_r.beat) begin
      for (int p = 0; p < PLANES; p++) o_data[p] <= merged[p][BEAT_W-1:0] & beat_mask;
      o_m_sel <= fine_step_r.m_sel;
      o_row   <= fine_step_r.row;
      o_first <= fine_step_r.first;
      o_last  <= fine_step_r.last;
      o_tag   <= fine_step_r.tag;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (DELAY >= 2);
  initial assert (BITS_256 == BITS_512);
  initial assert (PLANES >= 1);

  a_restart_without_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   fine_valid_r && fine_step_r.restart |-> !fine_step_r.beat);
`endif

endmodule
