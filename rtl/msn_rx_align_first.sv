// Lowest set request of a vector and the data that goes with it.
module msn_rx_align_first #(
    parameter  int N       = 32,
    parameter  int DATA_W  = 1,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0]             i_request,
    input  logic [      N-1:0][DATA_W-1:0] i_data,
    output logic                           o_any,
    output logic [INDEX_W-1:0]             o_index,
    output logic [ DATA_W-1:0]             o_data
);

  localparam int LEAVES = 1 << INDEX_W;

  // BINARY TREE, LOWER HALF WINS
  for (genvar level = 0; level <= INDEX_W; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [NODES-1:0]              any;
    logic [NODES-1:0][INDEX_W-1:0] index;
    logic [NODES-1:0][ DATA_W-1:0] data;

    if (level == 0) begin : g_leaf
      for (genvar node = 0; node < NODES; node++) begin : g_node
        if (node < N) begin : g_used
          assign any[node]  = i_request[node];
          assign data[node] = i_data[node];
        end else begin : g_pad
          assign any[node]  = 1'b0;
          assign data[node] = '0;
        end
        assign index[node] = '0;
      end
    end else begin : g_join
      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic               low_any;
        logic               high_any;
        logic [INDEX_W-1:0] low_index;
        logic [INDEX_W-1:0] high_index;
        logic [ DATA_W-1:0] low_data;
        logic [ DATA_W-1:0] high_data;

        assign low_any     = g_level[level-1].any[2*node];
        assign high_any    = g_level[level-1].any[2*node+1];
        assign low_index   = g_level[level-1].index[2*node];
        assign high_index  = g_level[level-1].index[2*node+1] | INDEX_W'(1 << (level - 1));
        assign low_data    = g_level[level-1].data[2*node];
        assign high_data   = g_level[level-1].data[2*node+1];

        assign any[node]   = low_any | high_any;
        assign index[node] = low_any ? low_index : high_index;
        assign data[node]  = low_any ? low_data : high_data;
      end
    end
  end

  assign o_any   = g_level[INDEX_W].any[0];
  assign o_index = g_level[INDEX_W].index[0];
  assign o_data  = g_level[INDEX_W].data[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_request)) begin
      assert (o_any == |i_request);
    end
    if (o_any === 1'b1) begin
      assert (32'(o_index) < N && i_request[o_index]);
      assert ((i_request & ((N'(1) << o_index) - N'(1))) == '0);
    end
  end
`endif

endmodule
