// Widths and pipeline depths of the HD component decoder engine.
package msn_hd_engine_pkg;

  import msn_pkg::T_MAX;
  import msn_pkg::ROW_W;

  localparam int DEGREE_W = $clog2(T_MAX + 1);
  localparam int POS_W = ROW_W + 1;  // bit index inside a component of 2m bits

  typedef logic [DEGREE_W-1:0] degree_t;
  typedef logic [POS_W-1:0] pos_t;

  // PIPELINE
  localparam int LOCATOR_LATENCY = 2;
  localparam int ROOTS_LATENCY = 6;
  localparam int POSITION_LATENCY = 2;
  localparam int HD_ENGINE_LATENCY = LOCATOR_LATENCY + ROOTS_LATENCY + POSITION_LATENCY;

endpackage
