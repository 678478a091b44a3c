// Decoder pipeline timing, engine flips and the conflict record of a decode in flight.
package msn_hd_conflict_pkg;

  import msn_pkg::ROW_W;
  import msn_pkg::DECODE_LATENCY;
  import msn_hd_engine_pkg::pos_t;
  import msn_hd_engine_pkg::HD_ENGINE_LATENCY;

  // TIMING
  // Ages count cycles from issue. A slot issued in cycle i is at age a in cycle i + a.
  localparam int READ_LATENCY = 2;  // store read request to syndromes
  localparam int RESULT_AGE = READ_LATENCY + HD_ENGINE_LATENCY;
  localparam int FLIP_AGE = RESULT_AGE + 1;
  localparam int DECIDE_AGE = DECODE_LATENCY - 1;

  // FLIPS
  typedef struct packed {
    logic found;  // position returned by the engine
    logic commit;  // found and not discarded, masked at the decision
    logic row_half;
    logic [ROW_W-1:0] index;  // crossing component, which is also the row or column of the bit
    pos_t pos;
  } flip_t;

  // RECORD
  localparam int RECORD_KEEP = 2;
  localparam int TALLY_W = 2;
  localparam int TALLY_OVER = 3;  // more than two

  typedef logic [TALLY_W-1:0] tally_t;

  typedef struct packed {
    tally_t                 count;
    pos_t [RECORD_KEEP-1:0] pos;
  } record_t;

  function automatic tally_t tally_add(tally_t a, tally_t b);
    logic [TALLY_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (TALLY_W + 1)'(TALLY_OVER)) ? tally_t'(TALLY_OVER) : sum[TALLY_W-1:0];
  endfunction

  // Positions of the newer commit fill the free entries, later ones only count.
  function automatic record_t record_merge(record_t old, tally_t count,
                                           pos_t [RECORD_KEEP-1:0] pos);
    record_t result;
    result.count = tally_add(old.count, count);
    result.pos   = old.pos;
    if (old.count == '0) begin
      result.pos = pos;
    end else if (old.count == tally_t'(1)) begin
      result.pos[1] = pos[0];
    end
    return result;
  endfunction

  // A position recorded exactly once has changed in flight, one recorded twice has not.
  function automatic logic record_changed(record_t record, pos_t pos);
    logic doubled;
    doubled = record.count == tally_t'(2) && record.pos[0] == record.pos[1];
    return (record.count == tally_t'(1) && record.pos[0] == pos)
        || (record.count == tally_t'(2) && !doubled && (record.pos[0] == pos || record.pos[1] == pos));
  endfunction

endpackage
