// Hunt, presync and sync decisions of the receive aligner, one line word per cycle.
module msn_rx_align_ctrl
  import msn_pkg::*;
#(
    parameter bit BUILD_SD = 1'b0,
    parameter int WORD_IDX_W = 9,
    parameter int LOOKAHEAD = 5,  // words a new check position lies ahead at least
    localparam int WORD_BITS = BUILD_SD ? SD_LINE_SAMPLES : HD_LINE_W,
    localparam int ROT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_srst,

    // WORD AT THE DECISION STAGE
    input logic                  i_valid,
    input logic [WORD_IDX_W-1:0] i_idx,
    input logic                  i_hunt_hit,
    input logic [LINE_POS_W-1:0] i_hunt_pos,
    input logic [     ROT_W-1:0] i_hunt_rot,
    input logic                  i_inside_hit,
    input logic [LINE_POS_W-1:0] i_inside_pos,
    input logic [     ROT_W-1:0] i_inside_rot,
    input logic                  i_check_en,
    input logic                  i_check_good,

    // LENGTH CHANGE FROM THE DEFRAMER
    input logic   i_len_update,
    input m_sel_e i_len_m_sel,

    // CHECK POSITION FOR THE SEARCH STAGE
    output logic                  o_target_valid,
    output logic [WORD_IDX_W-1:0] o_target_idx,
    output logic [LINE_POS_W-1:0] o_target_pos,
    output logic [     ROT_W-1:0] o_target_rot,
    output logic                  o_derotate,

    // WORD OUTPUT
    output logic                          o_valid,
    output logic                          o_frame_start,
    output logic         [LINE_POS_W-1:0] o_frame_pos,
    output logic                          o_sync,
    output m_sel_e                        o_m_sel,
    output align_state_e                  o_state,
    output logic         [     ROT_W-1:0] o_rotation,
    output logic                          o_loss,
    output logic                          o_sync_gained
);

  localparam int LOSS_BAD = 5;
  localparam int BAD_W = $clog2(LOSS_BAD);
  localparam int SUM_W = LINE_POS_W + 1;
  localparam m_sel_e LAST_M = BUILD_SD ? M_256 : M_512;
  localparam m_sel_e RESET_M = BUILD_SD ? MODE_RESET_SD.m_sel : MODE_RESET.m_sel;

  // Target of a check, named by the position of the last alignment word bit.
  typedef struct packed {
    logic [WORD_IDX_W-1:0] idx;
    logic [LINE_POS_W-1:0] pos;
  } target_t;

  // FRAME LENGTH IN WORDS AND BITS
  typedef logic [NUM_M-1:0][WORD_IDX_W-1:0] word_table_t;
  typedef logic [NUM_M-1:0][LINE_POS_W-1:0] bit_table_t;

  function automatic int frame_bits(m_sel_e m_sel);
    int m = mode_m(m_sel);
    return HDR_W + m * m;
  endfunction

  function automatic word_table_t frame_word_table();
    word_table_t table_value;
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      table_value[m_index] = WORD_IDX_W'(frame_bits(m_sel_e'(m_index)) / WORD_BITS);
    end
    return table_value;
  endfunction

  function automatic bit_table_t frame_rest_table();
    bit_table_t table_value;
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      table_value[m_index] = LINE_POS_W'(frame_bits(m_sel_e'(m_index)) % WORD_BITS);
    end
    return table_value;
  endfunction

  localparam word_table_t FRAME_WORDS = frame_word_table();
  localparam bit_table_t FRAME_REST = frame_rest_table();

  function automatic target_t advance(target_t from, m_sel_e m_sel);
    target_t             to;
    logic    [SUM_W-1:0] sum;
    sum = SUM_W'(from.pos) + SUM_W'(FRAME_REST[m_sel]);
    if (sum >= SUM_W'(WORD_BITS)) begin
      to.pos = LINE_POS_W'(sum - SUM_W'(WORD_BITS));
      to.idx = from.idx + FRAME_WORDS[m_sel] + WORD_IDX_W'(1);
    end else begin
      to.pos = LINE_POS_W'(sum);
      to.idx = from.idx + FRAME_WORDS[m_sel];
    end
    return to;
  endfunction

  // STATE
  align_state_e                  state_r;
  align_state_e                  state_nxt;
  logic         [     ROT_W-1:0] rot_r;
  logic         [     ROT_W-1:0] rot_nxt;
  m_sel_e                        m_try_r;  // presync distance under test
  m_sel_e                        m_try_nxt;
  target_t                       anchor_r;  // hunt position
  target_t                       anchor_nxt;
  logic                          target_valid_r;
  logic                          target_valid_nxt;
  target_t                       target_r;
  target_t                       target_nxt;
  logic         [     BAD_W-1:0] bad_r;
  logic         [     BAD_W-1:0] bad_nxt;
  m_sel_e                        frame_m_r;
  m_sel_e                        frame_m_nxt;
  logic                          len_pending_r;
  logic                          len_pending_nxt;
  logic                          resume_r;  // hunt only candidates starting in the word
  logic                          resume_nxt;
  m_sel_e                        len_m_r;
  m_sel_e                        len_m_nxt;
  logic                          frame_start_nxt;
  logic         [LINE_POS_W-1:0] frame_pos_nxt;
  logic                          loss_nxt;
  logic                          gained_nxt;

  // FRAME START OF THE TRACKED FRAME
  logic                          start_here;
  logic         [LINE_POS_W-1:0] start_pos;
  logic                          len_request;
  m_sel_e                        len_request_m;

  // The alignment word may end one word after its frame starts.
  always_comb begin
    start_here = 1'b0;
    if (target_valid_r) begin
      if (target_r.pos >= LINE_POS_W'(ALIGN_W - 1)) begin
        start_here = target_r.idx == i_idx;
      end else begin
        start_here = target_r.idx == i_idx + WORD_IDX_W'(1);
      end
    end
  end

  always_comb begin
    if (target_r.pos >= LINE_POS_W'(ALIGN_W - 1)) begin
      start_pos = target_r.pos - LINE_POS_W'(ALIGN_W - 1);
    end else begin
      start_pos = target_r.pos + LINE_POS_W'(WORD_BITS - ALIGN_W + 1);
    end
  end

  // HUNT RESULT IN USE
  logic                  found;
  logic [LINE_POS_W-1:0] found_pos;
  logic [     ROT_W-1:0] found_rot;

  assign found         = resume_r ? i_inside_hit : i_hunt_hit;
  assign found_pos     = resume_r ? i_inside_pos : i_hunt_pos;
  assign found_rot     = resume_r ? i_inside_rot : i_hunt_rot;

  // A pulse in this cycle already counts for a frame start decided now.
  assign len_request   = i_len_update | len_pending_r;
  assign len_request_m = i_len_update ? i_len_m_sel : len_m_r;

  // DECISION
  always_comb begin
    logic   hunt_now;
    m_sel_e frame_m;

    state_nxt        = state_r;
    rot_nxt          = rot_r;
    m_try_nxt        = m_try_r;
    anchor_nxt       = anchor_r;
    target_valid_nxt = target_valid_r;
    target_nxt       = target_r;
    bad_nxt          = bad_r;
    frame_m_nxt      = frame_m_r;
    len_pending_nxt  = len_request;
    len_m_nxt        = len_request_m;
    resume_nxt       = resume_r;
    frame_start_nxt  = 1'b0;
    frame_pos_nxt    = '0;
    loss_nxt         = 1'b0;
    gained_nxt       = 1'b0;
    hunt_now         = 1'b0;

    frame_m          = frame_m_r;
    if (state_r == ALIGN_SYNC && start_here && len_request) begin
      frame_m = len_request_m;
    end

    if (i_valid) begin
      unique case (state_r)
        ALIGN_HUNT: begin
          hunt_now = 1'b1;
        end

        ALIGN_PRESYNC: begin
          if (i_check_en) begin
            if (i_check_good) begin
              state_nxt  = ALIGN_SYNC;
              frame_m    = m_try_r;
              target_nxt = advance(target_r, m_try_r);
              bad_nxt    = '0;
              gained_nxt = 1'b1;
            end else if (m_try_r == LAST_M) begin
              state_nxt        = ALIGN_HUNT;
              target_valid_nxt = 1'b0;
              resume_nxt       = 1'b1;
            end else begin
              m_try_nxt  = m_sel_e'(m_try_r + 3'd1);
              target_nxt = advance(anchor_r, m_try_nxt);
            end
          end
        end

        ALIGN_SYNC: begin
          if (i_check_en) begin
            target_nxt = advance(target_r, frame_m);
            if (i_check_good) begin
              bad_nxt = '0;
            end else if (bad_r == BAD_W'(LOSS_BAD - 1)) begin
              state_nxt        = ALIGN_HUNT;
              target_valid_nxt = 1'b0;
              bad_nxt          = '0;
              loss_nxt         = 1'b1;
              resume_nxt       = 1'b1;
            end else begin
              bad_nxt = bad_r + BAD_W'(1);
            end
          end
        end

        default: begin
          state_nxt = ALIGN_HUNT;
        end
      endcase

      if (hunt_now) begin
        resume_nxt = 1'b0;
      end

      if (hunt_now && found) begin
        state_nxt        = ALIGN_PRESYNC;
        rot_nxt          = found_rot;
        m_try_nxt        = M_256;
        anchor_nxt       = '{idx: i_idx, pos: found_pos};
        target_valid_nxt = 1'b1;
        target_nxt       = advance('{idx: i_idx, pos: found_pos}, M_256);
      end

      if (start_here && state_nxt == ALIGN_SYNC) begin
        frame_start_nxt = 1'b1;
        frame_pos_nxt   = start_pos;
        frame_m_nxt     = frame_m;
        len_pending_nxt = 1'b0;
      end else if (state_nxt == ALIGN_SYNC) begin
        frame_m_nxt = frame_m;
      end
    end

    // Length changes are only taken while in sync.
    if (state_nxt != ALIGN_SYNC) begin
      len_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      state_r        <= ALIGN_HUNT;
      rot_r          <= '0;
      m_try_r        <= M_256;
      anchor_r       <= '0;
      target_valid_r <= 1'b0;
      target_r       <= '0;
      bad_r          <= '0;
      frame_m_r      <= RESET_M;
      len_pending_r  <= 1'b0;
      len_m_r        <= RESET_M;
      resume_r       <= 1'b1;
      o_valid        <= 1'b0;
      o_frame_start  <= 1'b0;
      o_frame_pos    <= '0;
      o_loss         <= 1'b0;
      o_sync_gained  <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      rot_r          <= rot_nxt;
      m_try_r        <= m_try_nxt;
      anchor_r       <= anchor_nxt;
      target_valid_r <= target_valid_nxt;
      target_r       <= target_nxt;
      bad_r          <= bad_nxt;
      frame_m_r      <= frame_m_nxt;
      len_pending_r  <= len_pending_nxt;
      len_m_r        <= len_m_nxt;
      resume_r       <= resume_nxt;
      o_valid        <= i_valid;
      o_frame_start  <= frame_start_nxt;
      o_frame_pos    <= frame_pos_nxt;
      o_loss         <= loss_nxt;
      o_sync_gained  <= gained_nxt;
    end
  end

  // COPY FOR THE SEARCH STAGE
  // The search stage fans the target and rotation out over the whole word, so it reads a copy
  // one cycle behind. A new target always lies more than LOOKAHEAD words ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      o_target_valid <= 1'b0;
      o_target_idx   <= '0;
      o_target_pos   <= '0;
      o_target_rot   <= '0;
    end else begin
      o_target_valid <= target_valid_r;
      o_target_idx   <= target_r.idx;
      o_target_pos   <= target_r.pos;
      o_target_rot   <= rot_r;
    end
  end

  // OUTPUTS
  // The word in which loss is declared still ends the last block received in sync, so it is
  // derotated too.
  assign o_derotate = state_nxt == ALIGN_SYNC || state_r == ALIGN_SYNC;
  assign o_sync     = state_r == ALIGN_SYNC;
  assign o_m_sel    = frame_m_r;
  assign o_state    = state_r;
  assign o_rotation = rot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WORD_IDX_W-1:0] target_ahead;

  assign target_ahead = target_nxt.idx - i_idx;

  property p_state_legal;
    @(posedge i_clk) disable iff (!i_rst_n) state_r inside {ALIGN_HUNT, ALIGN_PRESYNC, ALIGN_SYNC};
  endproperty
  a_state_legal :
  assert property (p_state_legal);

  property p_target_with_state;
    @(posedge i_clk) disable iff (!i_rst_n) target_valid_r == (state_r != ALIGN_HUNT);
  endproperty
  a_target_with_state :
  assert property (p_target_with_state);

  // A new target must lie past every word already in the search pipeline.
  property p_target_ahead;
    @(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_valid && target_valid_nxt && target_nxt != target_r |-> 32'(target_ahead) > LOOKAHEAD;
  endproperty
  a_target_ahead :
  assert property (p_target_ahead);

  property p_check_matches_target;
    @(posedge i_clk) disable iff (!i_rst_n || i_srst)
    i_valid |-> i_check_en == (target_valid_r && target_r.idx == i_idx);
  endproperty
  a_check_matches_target :
  assert property (p_check_matches_target);

  property p_bad_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(bad_r) < LOSS_BAD;
  endproperty
  a_bad_bounded :
  assert property (p_bad_bounded);

  property p_loss_from_sync;
    @(posedge i_clk) disable iff (!i_rst_n || i_srst)
    loss_nxt |-> state_r == ALIGN_SYNC && bad_r == BAD_W'(LOSS_BAD - 1) && !i_check_good;
  endproperty
  a_loss_from_sync :
  assert property (p_loss_from_sync);

  property p_target_in_word;
    @(posedge i_clk) disable iff (!i_rst_n) target_valid_r |-> 32'(target_r.pos) < WORD_BITS;
  endproperty
  a_target_in_word :
  assert property (p_target_in_word);
`endif

endmodule
