// Alignment word hunt with the two-of-four part rule over every candidate of a word.
module msn_rx_align_hunt
  import msn_pkg::*;
#(
    parameter  bit BUILD_SD    = 1'b0,
    localparam int WORD_BITS   = BUILD_SD ? SD_LINE_SAMPLES : HD_LINE_W,
    localparam int NUM_STREAMS = BUILD_SD ? 1 : 2,
    localparam int SEARCH_W    = WORD_BITS + ALIGN_W - 1,
    localparam int ROT_W       = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SEARCH STAGE
    input logic [NUM_STREAMS-1:0][SEARCH_W-1:0] i_window,

    // FIRST CANDIDATE, THREE CYCLES LATER
    output logic                  o_hit,
    output logic [LINE_POS_W-1:0] o_pos,
    output logic [     ROT_W-1:0] o_rot,

    // FIRST CANDIDATE THAT STARTS IN THE WORD
    output logic                  o_inside_hit,
    output logic [LINE_POS_W-1:0] o_inside_pos,
    output logic [     ROT_W-1:0] o_inside_rot
);

  localparam int NUM_ROT = 4;
  localparam int PART_W = 16;
  localparam int NUM_PARTS = ALIGN_W / PART_W;
  localparam int SLICE_W = 128;
  localparam int NUM_SLICES = WORD_BITS / SLICE_W;
  localparam int GROUP_W = 64;
  localparam int GROUP_POS_W = $clog2(GROUP_W);
  localparam int NUM_GROUPS = WORD_BITS / GROUP_W;
  localparam int GROUP_IDX_W = LINE_POS_W - GROUP_POS_W;
  localparam int GROUP_DATA_W = GROUP_POS_W + ROT_W;

  // PART COMPARE AND TWO-OF-FOUR (STAGE 2)
  logic [  NUM_ROT-1:0][WORD_BITS-1:0] rot_hit;
  logic [WORD_BITS-1:0]                hit_p2;
  logic [    ROT_W-1:0][WORD_BITS-1:0] hit_rot_p2;
  logic [WORD_BITS-1:0]                hit_r2;
  logic [    ROT_W-1:0][WORD_BITS-1:0] hit_rot_r2;

  function automatic logic two_of_four(logic [NUM_PARTS-1:0] equal);
    return (equal[0] & equal[1]) | (equal[0] & equal[2]) | (equal[0] & equal[3])
         | (equal[1] & equal[2]) | (equal[1] & equal[3]) | (equal[2] & equal[3]);
  endfunction

  // Rotations 0 and 90 compare with the word, 180 and 270 with its inverse. The positions are
  // split into slices of 128 so that no elaboration loop grows past a few thousand passes.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [NUM_ROT-1:0][SLICE_W-1:0] slice_hit;

    always_comb begin
      slice_hit = '0;
      for (int offset = 0; offset < SLICE_W; offset++) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          logic [  ALIGN_W-1:0] candidate;
          logic [NUM_PARTS-1:0] equal;
          logic [NUM_PARTS-1:0] inverse;

          candidate = i_window[stream][slice*SLICE_W+offset+:ALIGN_W];
          for (int part = 0; part < NUM_PARTS; part++) begin
            equal[part]   = candidate[part*PART_W+:PART_W] == ALIGN_WORD[part*PART_W+:PART_W];
            inverse[part] = candidate[part*PART_W+:PART_W] == ~ALIGN_WORD[part*PART_W+:PART_W];
          end
          slice_hit[stream][offset]   = two_of_four(equal);
          slice_hit[stream+2][offset] = two_of_four(inverse);
        end
      end
    end

    for (genvar rot = 0; rot < NUM_ROT; rot++) begin : g_rot
      assign rot_hit[rot][slice*SLICE_W+:SLICE_W] = slice_hit[rot];
    end
  end

  assign hit_p2 = rot_hit[0] | rot_hit[1] | rot_hit[2] | rot_hit[3];

  // lowest rotation wins
  assign hit_rot_p2[0] = ~rot_hit[0] & (rot_hit[1] | (~rot_hit[2] & rot_hit[3]));
  assign hit_rot_p2[1] = ~rot_hit[0] & ~rot_hit[1];

  always_ff @(posedge i_clk) begin
    hit_r2     <= hit_p2;
    hit_rot_r2 <= hit_rot_p2;
  end

  // FIRST HIT IN EACH GROUP (STAGE 3)
  logic [NUM_GROUPS-1:0]                   group_any_p3;
  logic [NUM_GROUPS-1:0][GROUP_DATA_W-1:0] group_data_p3;
  logic [NUM_GROUPS-1:0]                   group_any_r3;
  logic [NUM_GROUPS-1:0][GROUP_DATA_W-1:0] group_data_r3;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    logic [    GROUP_W-1:0]            request;
    logic [    GROUP_W-1:0][ROT_W-1:0] rot;
    logic [GROUP_POS_W-1:0]            first_pos;
    logic [      ROT_W-1:0]            first_rot;

    assign request = hit_r2[group*GROUP_W+:GROUP_W];

    always_comb begin
      for (int bit_idx = 0; bit_idx < GROUP_W; bit_idx++) begin
        rot[bit_idx] = {hit_rot_r2[1][group*GROUP_W+bit_idx], hit_rot_r2[0][group*GROUP_W+bit_idx]};
      end
    end

    msn_rx_align_first #(
        .N     (GROUP_W),
        .DATA_W(ROT_W)
    ) u_first (
        .i_request(request),
        .i_data   (rot),
        .o_any    (group_any_p3[group]),
        .o_index  (first_pos),
        .o_data   (first_rot)
    );

    assign group_data_p3[group] = {first_pos, first_rot};
  end

  // Group 0 ends with the first candidate that starts in the word.
  logic             inside_first_r3;
  logic [ROT_W-1:0] inside_first_rot_r3;

  always_ff @(posedge i_clk) begin
    group_any_r3        <= group_any_p3;
    group_data_r3       <= group_data_p3;
    inside_first_r3     <= hit_r2[ALIGN_W-1];
    inside_first_rot_r3 <= {hit_rot_r2[1][ALIGN_W-1], hit_rot_r2[0][ALIGN_W-1]};
  end

  // FIRST GROUP (STAGE 4)
  localparam int FIRST_INDEX_W = $clog2(NUM_GROUPS);

  logic                     rest_any;
  logic [FIRST_INDEX_W-1:0] rest_group;
  logic [ GROUP_DATA_W-1:0] rest_data;
  logic [   LINE_POS_W-1:0] rest_pos;
  logic [   LINE_POS_W-1:0] head_pos;

  // groups after group 0, shared by both results
  msn_rx_align_first #(
      .N     (NUM_GROUPS),
      .DATA_W(GROUP_DATA_W)
  ) u_first_group (
      .i_request({group_any_r3[NUM_GROUPS-1:1], 1'b0}),
      .i_data   (group_data_r3),
      .o_any    (rest_any),
      .o_index  (rest_group),
      .o_data   (rest_data)
  );

  assign rest_pos = {GROUP_IDX_W'(rest_group), rest_data[GROUP_DATA_W-1:ROT_W]};
  assign head_pos = LINE_POS_W'(group_data_r3[0][GROUP_DATA_W-1:ROT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hit        <= 1'b0;
      o_inside_hit <= 1'b0;
    end else begin
      o_hit        <= group_any_r3[0] | rest_any;
      o_inside_hit <= inside_first_r3 | rest_any;
    end
    o_pos        <= group_any_r3[0] ? head_pos : rest_pos;
    o_rot        <= group_any_r3[0] ? group_data_r3[0][ROT_W-1:0] : rest_data[ROT_W-1:0];
    o_inside_pos <= inside_first_r3 ? LINE_POS_W'(ALIGN_W - 1) : rest_pos;
    o_inside_rot <= inside_first_r3 ? inside_first_rot_r3 : rest_data[ROT_W-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_GROUPS * GROUP_W == WORD_BITS);
    assert (GROUP_W == ALIGN_W);
    assert (NUM_SLICES * SLICE_W == WORD_BITS);
    assert (NUM_PARTS == 4);
  end

  property p_hit_in_word;
    @(posedge i_clk) disable iff (!i_rst_n) o_hit |-> 32'(o_pos) < WORD_BITS;
  endproperty
  a_hit_in_word :
  assert property (p_hit_in_word);

  property p_inside_not_before;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_inside_hit |-> o_hit && o_pos <= o_inside_pos && o_inside_pos >= LINE_POS_W'(ALIGN_W - 1);
  endproperty
  a_inside_not_before :
  assert property (p_inside_not_before);

  if (BUILD_SD) begin : g_sd_assert
    property p_sd_no_quadrature;
      @(posedge i_clk) disable iff (!i_rst_n) o_hit |-> !o_rot[0];
    endproperty
    a_sd_no_quadrature :
    assert property (p_sd_no_quadrature);
  end
`endif

endmodule
