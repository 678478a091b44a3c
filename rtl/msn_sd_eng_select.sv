// Four least reliable positions of a line by a four-stage merge tree.
module msn_sd_eng_select
  import msn_pkg::*;
  import msn_sd_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  sd_line_mag_t i_mag,
    output sd_lrp_list_t o_lrp     // four stages after i_mag
);

  localparam int STAGES = 4;
  localparam int FAN_IN = 4;  // lists merged per node and stage
  localparam int NODES1 = SD_N / FAN_IN;
  localparam int NODES2 = NODES1 / FAN_IN;
  localparam int NODES3 = NODES2 / FAN_IN;

  // LEAVES
  sd_lrp_list_t [SD_N-1:0] leaf;

  always_comb begin
    for (int i = 0; i < SD_N; i++) begin
      leaf[i] = {SD_LRP{sd_lrp_entry_t'({SD_MAG_EMPTY, SD_POS_W'(0)})}};
      leaf[i][0] = '{mag: {1'b0, i_mag[i]}, pos: SD_POS_W'(i)};
    end
  end

  // STAGE 1: 256 TO 64
  sd_lrp_list_t [NODES1-1:0] level1_nxt;
  sd_lrp_list_t [NODES1-1:0] level1_r;

  for (genvar n = 0; n < NODES1; n++) begin : g_level1
    assign level1_nxt[n] = sd_lrp_merge4(leaf[4*n], leaf[4*n+1], leaf[4*n+2], leaf[4*n+3]);
  end

  always_ff @(posedge i_clk) level1_r <= level1_nxt;

  // STAGE 2: 64 TO 16
  sd_lrp_list_t [NODES2-1:0] level2_nxt;
  sd_lrp_list_t [NODES2-1:0] level2_r;

  for (genvar n = 0; n < NODES2; n++) begin : g_level2
    assign level2_nxt[n] = sd_lrp_merge4(
        level1_r[4*n], level1_r[4*n+1], level1_r[4*n+2], level1_r[4*n+3]
    );
  end

  always_ff @(posedge i_clk) level2_r <= level2_nxt;

  // STAGE 3: 16 TO 4
  sd_lrp_list_t [NODES3-1:0] level3_nxt;
  sd_lrp_list_t [NODES3-1:0] level3_r;

  for (genvar n = 0; n < NODES3; n++) begin : g_level3
    assign level3_nxt[n] = sd_lrp_merge4(
        level2_r[4*n], level2_r[4*n+1], level2_r[4*n+2], level2_r[4*n+3]
    );
  end

  always_ff @(posedge i_clk) level3_r <= level3_nxt;

  // STAGE 4: ROOT
  sd_lrp_list_t root_r;

  always_ff @(posedge i_clk) begin
    root_r <= sd_lrp_merge4(level3_r[0], level3_r[1], level3_r[2], level3_r[3]);
  end

  assign o_lrp = root_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_valid};
  end

  // verilog_format: off
  for (genvar k = 1; k < SD_LRP; k++) begin : g_order
    a_lrp_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-1] |-> root_r[k-1].mag < root_r[k].mag
        || (root_r[k-1].mag == root_r[k].mag && root_r[k-1].pos < root_r[k].pos))
    else $error("least reliable positions out of order at %0d", k);
  end

  a_lrp_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-1] |-> root_r[SD_LRP-1].mag != SD_MAG_EMPTY)
  else $error("empty entry among the least reliable positions");
  // verilog_format: on
`endif

endmodule
