// Transmit frame builder, up to one beat per cycle.
module msn_frame_builder
  import msn_pkg::*;
#(
    parameter int    QUEUE_DEPTH = 5,
    parameter mode_t RESET_MODE  = MODE_RESET  // mode reported before the first frame
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_srst,
    input  logic     [FIFO_LEVEL_W-1:0]               i_level,
    input  logic     [             1:0]               i_head_valid,
    input  logic     [             1:0][CLIENT_W-1:0] i_head_data,
    output logic     [             1:0]               o_pop,
    input  tx_cfg_t                                   i_cfg_active,
    input  logic                                      i_cfg_pending,
    output logic                                      o_cfg_apply,
    input  logic                                      i_remote_defect,
    input  logic                                      i_remote_uncorrectable,
    output logic                                      o_beat_valid,
    input  logic                                      i_beat_ready,
    output logic     [      BEAT_W-1:0]               o_beat_data,
    output tx_beat_t                                  o_beat,
    output logic                                      o_frame_start,
    output logic                                      o_drain,
    output mode_t                                     o_line_mode
);

  // BEAT LENGTHS
  localparam int T_SEL_NUM = 4;
  localparam int M_SEL_NUM = 8;
  localparam mode_t SD_MODE = '{t_sel: T_2, m_sel: M_256, code: CODE_SD};

  function automatic int beat_info(mode_t mode);
    return mode_rows_per_beat(mode.m_sel) * mode_info_per_row(mode);
  endfunction

  // Longest (or, with shortest set, shortest) beat of information bits over all modes
  function automatic int beat_info_bound(logic shortest);
    int bound;
    mode_t mode;
    bound = beat_info(SD_MODE);
    for (int t = 0; t < T_SEL_NUM; t++) begin
      for (int m = 0; m < M_SEL_NUM; m++) begin
        mode = '{t_sel: t_sel_e'(t), m_sel: m_sel_e'(m), code: CODE_HD};
        if (mode_valid(
                mode
            ) && (shortest ? beat_info(
                mode
            ) < bound : beat_info(
                mode
            ) > bound)) begin
          bound = beat_info(mode);
        end
      end
    end
    return bound;
  endfunction

  localparam int INFO_MAX = beat_info_bound(1'b0);
  localparam int INFO_MIN = beat_info_bound(1'b1);
  localparam int INFO_CNT_W = $clog2(INFO_MAX + 1);
  localparam int ROWS_W = $clog2(BEAT_ROWS_MAX + 1);

  // WINDOW GEOMETRY
  localparam int WINDOW_WORDS = 3;
  localparam int WORD_POS_W = $clog2(CLIENT_W);
  localparam int SUM_W = WORD_POS_W + 2;
  localparam int OH_POS = CLIENT_W - OH_W;  // overhead sits at the top of the word before slot 0
  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int BIP_W = 8;
  localparam int HEADS = 2;
  localparam int POP_W = $clog2(HEADS + 1);

  typedef enum logic [1:0] {
    FRAME_APPLY  = 2'd0,
    FRAME_HEADER = 2'd1,
    FRAME_BLOCK  = 2'd2
  } frame_state_e;

  // CONTROL STATE
  frame_state_e state_r;
  frame_state_e state_nxt;
  logic [CREDIT_W-1:0] inflight_r;
  logic [CREDIT_W-1:0] inflight_nxt;
  mode_t frame_mode_r;
  mode_t frame_mode_nxt;
  logic frame_chain_r;
  logic frame_chain_nxt;
  logic prbs_frame_r;
  logic prbs_frame_nxt;
  logic [INFO_CNT_W-1:0] info_bits_r;
  logic [INFO_CNT_W-1:0] info_bits_nxt;
  logic [ROWS_W-1:0] rows_r;
  logic [ROWS_W-1:0] rows_nxt;
  logic [ROW_W-1:0] last_row_r;
  logic [ROW_W-1:0] last_row_nxt;
  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] row_nxt;
  logic [SLOT_W-1:0] count_r;
  logic [SLOT_W-1:0] count_nxt;
  logic [SLOT_W-1:0] gap_r;  // S - C
  logic [SLOT_W-1:0] gap_nxt;
  logic [SLOT_W-1:0] slots_left_r;
  logic [SLOT_W-1:0] slots_left_nxt;
  logic [SLOT_W-1:0] acc0_r;  // j*C mod S for the next slot j
  logic [SLOT_W-1:0] acc0_nxt;
  logic [SLOT_W-1:0] acc1_r;  // the same for slot j+1
  logic [SLOT_W-1:0] acc1_nxt;
  logic [SUM_W-1:0] next_sum_r;  // offset of the last beat plus the beat length
  logic [SUM_W-1:0] next_sum_nxt;
  logic [BIP_W-1:0] bip_r;
  logic [BIP_W-1:0] bip_nxt;

  // OVERHEAD FIELDS
  logic [SLOT_W-1:0] oh_count_r;
  logic [SLOT_W-1:0] oh_count_nxt;
  logic oh_defect_r;
  logic oh_defect_nxt;
  logic oh_uncorr_r;
  logic oh_uncorr_nxt;
  logic [BIP_W-1:0] oh_bip_r;
  logic [BIP_W-1:0] oh_bip_nxt;
  tx_cfg_t oh_cfg_r;
  tx_cfg_t oh_cfg_nxt;

  // WINDOW STAGE
  logic s0_valid_r;
  tx_beat_t s0_beat_r;
  tx_beat_t s0_beat_nxt;
  hdr_fields_t s0_fields_r;
  hdr_fields_t s0_fields_nxt;
  logic [WINDOW_WORDS-1:0][CLIENT_W-1:0] window_r;
  logic [WINDOW_WORDS-1:0][CLIENT_W-1:0] window_nxt;
  logic [WORD_POS_W-1:0] offset_r;
  logic [WORD_POS_W-1:0] offset_nxt;
  logic [SCR_LEN-1:0] scr_r;
  logic [SCR_LEN-1:0] scr_nxt;

  // NEXT FRAME
  hdr_fields_t frame_fields;
  logic frame_prbs;
  logic [SLOT_W-1:0] frame_count;
  logic [SLOT_W-1:0] frame_slots;
  logic [INFO_CNT_W-1:0] frame_info_bits;
  logic [ROWS_W-1:0] frame_rows;
  logic [ROW_W-1:0] frame_last_row;

  // BEAT ISSUE
  logic run;
  logic credit_ok;
  logic issue_header;
  logic issue_block;
  logic first_beat;
  logic last_beat;
  logic load_two;
  logic take_a;
  logic take_b;
  logic [POP_W-1:0] words_needed;
  logic [POP_W-1:0] words_ready;
  logic [POP_W-1:0] pops;
  logic [HEADS-1:0][CLIENT_W-1:0] prbs_word;
  logic [HEADS-1:0][CLIENT_W-1:0] source_word;
  logic [HEADS-1:0][BIP_W-1:0] source_fold;
  logic [CLIENT_W-1:0] word_a;
  logic [CLIENT_W-1:0] word_b;
  logic [BIP_W-1:0] bip_a;
  logic [BIP_W-1:0] bip_b;
  overhead_t oh_fields;
  logic [CLIENT_W-1:0] oh_word;
  logic [SLOT_W-1:0] acc_step1;
  logic [SLOT_W-1:0] acc_step2;
  logic [SCR_LEN-1:0] scr_step;
  logic beat_taken;

  function automatic logic [SLOT_W-1:0] sigma_step(logic [SLOT_W-1:0] acc, logic [SLOT_W-1:0] gap,
                                                   logic [SLOT_W-1:0] count);
    return (acc >= gap) ? acc - gap : acc + count;
  endfunction

  function automatic logic [BIP_W-1:0] bip_fold(logic [CLIENT_W-1:0] word);
    logic [BIP_W-1:0][CLIENT_W/BIP_W-1:0] lanes;
    logic [BIP_W-1:0] folded;
    for (int b = 0; b < CLIENT_W / BIP_W; b++) begin
      for (int i = 0; i < BIP_W; i++) lanes[i][b] = word[b*BIP_W+i];
    end
    for (int i = 0; i < BIP_W; i++) folded[i] = ^lanes[i];
    return folded;
  endfunction

  // FRAME SEQUENCE
  msn_frame_sequencer #(
      .RESET_MODE(RESET_MODE),
      .INFO_CNT_W(INFO_CNT_W),
      .ROWS_W    (ROWS_W)
  ) u_sequencer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_srst       (i_srst),
      .i_active_mode(i_cfg_active.mode),
      .i_active_prbs(i_cfg_active.prbs_en),
      .i_level      (i_level),
      .i_issue      (issue_header),
      .o_fields     (frame_fields),
      .o_prbs       (frame_prbs),
      .o_count      (frame_count),
      .o_slots      (frame_slots),
      .o_info_bits  (frame_info_bits),
      .o_rows       (frame_rows),
      .o_last_row   (frame_last_row),
      .o_drain      (o_drain),
      .o_line_mode  (o_line_mode)
  );

  // BEAT ISSUE
  assign run = !i_srst;
  assign credit_ok = inflight_r < CREDIT_W'(QUEUE_DEPTH);
  assign first_beat = row_r == '0;
  assign last_beat = row_r == last_row_r;
  assign load_two = first_beat || next_sum_r[SUM_W-1];
  assign take_a = slots_left_r != '0 && acc0_r >= gap_r;
  assign take_b = load_two && slots_left_r > SLOT_W'(1) && acc1_r >= gap_r;
  assign words_needed = POP_W'(take_a) + POP_W'(take_b);

  always_comb begin
    if (prbs_frame_r) words_ready = POP_W'(HEADS);
    else if (!i_head_valid[0]) words_ready = '0;
    else if (!i_head_valid[1]) words_ready = POP_W'(1);
    else words_ready = POP_W'(HEADS);
  end

  assign issue_header = run && state_r == FRAME_HEADER && credit_ok;
  assign issue_block = run && state_r == FRAME_BLOCK && credit_ok && words_needed <= words_ready;
  assign pops = issue_block ? words_needed : '0;
  assign o_pop = prbs_frame_r ? '0 : pops;
  // The apply cycle waits for credit, so the header always issues in the next cycle and a shadow
  // write up to the cycle before it still reaches the frame.
  assign o_cfg_apply = run && state_r == FRAME_APPLY && credit_ok && i_cfg_pending && !o_drain;
  assign o_frame_start = issue_header;

  // WORDS ENTERING THE WINDOW
  assign source_word = prbs_frame_r ? prbs_word : i_head_data;
  assign word_a = take_a ? source_word[0] : '0;

  always_comb begin
    if (!take_b) word_b = '0;
    else if (take_a) word_b = source_word[1];
    else word_b = source_word[0];
  end

  // BIP-8 of the words taken, folded ahead of the slot decision
  always_comb begin
    for (int i = 0; i < HEADS; i++) source_fold[i] = bip_fold(source_word[i]);
  end

  assign bip_a = take_a ? source_fold[0] : '0;

  always_comb begin
    if (!take_b) bip_b = '0;
    else if (take_a) bip_b = source_fold[1];
    else bip_b = source_fold[0];
  end

  // OVERHEAD WORD
  assign oh_fields = '{
          reserved: '0,
          user: oh_cfg_r.oh_user,
          config_echo: {1'b0, oh_cfg_r.prbs_en, frame_mode_r},
          bip8: oh_bip_r,
          alarm_reserved: '0,
          remote_uncorrectable: oh_uncorr_r,
          remote_defect: oh_defect_r,
          count_copy2: oh_count_r,
          count_copy1: oh_count_r,
          count: oh_count_r
      };

  assign oh_word = {OH_W'(oh_fields), {OH_POS{1'b0}}};

  // SLOT SPREAD
  assign acc_step1 = sigma_step(acc1_r, gap_r, count_r);
  assign acc_step2 = sigma_step(acc_step1, gap_r, count_r);

  msn_tx_scrambler_step u_scrambler_step (
      .i_mode (frame_mode_r),
      .i_state(scr_r),
      .o_state(scr_step)
  );

  // NEXT STATE
  always_comb begin
    state_nxt       = state_r;
    frame_mode_nxt  = frame_mode_r;
    frame_chain_nxt = frame_chain_r;
    prbs_frame_nxt  = prbs_frame_r;
    info_bits_nxt   = info_bits_r;
    rows_nxt        = rows_r;
    last_row_nxt    = last_row_r;
    row_nxt         = row_r;
    count_nxt       = count_r;
    gap_nxt         = gap_r;
    slots_left_nxt  = slots_left_r;
    acc0_nxt        = acc0_r;
    acc1_nxt        = acc1_r;
    next_sum_nxt    = next_sum_r;
    bip_nxt         = bip_r;
    oh_count_nxt    = oh_count_r;
    oh_defect_nxt   = oh_defect_r;
    oh_uncorr_nxt   = oh_uncorr_r;
    oh_bip_nxt      = oh_bip_r;
    oh_cfg_nxt      = oh_cfg_r;
    s0_beat_nxt     = s0_beat_r;
    s0_fields_nxt   = s0_fields_r;
    window_nxt      = window_r;
    offset_nxt      = offset_r;
    scr_nxt         = scr_r;

    unique case (state_r)
      FRAME_APPLY: if (credit_ok) state_nxt = FRAME_HEADER;

      FRAME_HEADER: begin
        if (issue_header) begin
          state_nxt = FRAME_BLOCK;
          frame_mode_nxt = frame_fields.mode;
          frame_chain_nxt = frame_fields.chain_start;
          prbs_frame_nxt = frame_prbs;
          info_bits_nxt = frame_info_bits;
          rows_nxt = frame_rows;
          last_row_nxt = frame_last_row;
          row_nxt = '0;
          count_nxt = frame_count;
          gap_nxt = frame_slots - frame_count;
          slots_left_nxt = frame_slots;
          acc0_nxt = '0;
          acc1_nxt = frame_count;  // also right for C = S, where every slot carries data
          next_sum_nxt = SUM_W'(OH_POS) + SUM_W'(frame_info_bits);
          bip_nxt = '0;
          oh_count_nxt = frame_count;
          oh_defect_nxt = i_remote_defect;
          oh_uncorr_nxt = i_remote_uncorrectable;
          oh_bip_nxt = bip_r;
          oh_cfg_nxt = i_cfg_active;
          s0_fields_nxt = frame_fields;
          s0_beat_nxt = '{
              header: 1'b1,
              last: 1'b0,
              chain_start: frame_fields.chain_start,
              mode: frame_fields.mode,
              row: '0
          };
        end
      end

      FRAME_BLOCK: begin
        if (issue_block) begin
          if (last_beat) state_nxt = FRAME_APPLY;
          row_nxt = row_r + ROW_W'(rows_r);
          bip_nxt = bip_r ^ bip_a ^ bip_b;
          s0_beat_nxt = '{
              header: 1'b0,
              last: last_beat,
              chain_start: frame_chain_r,
              mode: frame_mode_r,
              row: row_r
          };

          // Beat 0 opens with the overhead word, so it always loads two slots.
          if (first_beat) begin
            window_nxt = {word_b, word_a, oh_word};
            offset_nxt = WORD_POS_W'(OH_POS);
            scr_nxt    = '1;
          end else begin
            if (load_two) window_nxt = {word_b, word_a, window_r[2]};
            else window_nxt = {word_a, window_r[2], window_r[1]};
            offset_nxt   = next_sum_r[WORD_POS_W-1:0];
            next_sum_nxt = SUM_W'(next_sum_r[WORD_POS_W-1:0]) + SUM_W'(info_bits_r);
            scr_nxt      = scr_step;
          end

          if (load_two) begin
            acc0_nxt = acc_step1;
            acc1_nxt = acc_step2;
            slots_left_nxt = (slots_left_r > SLOT_W'(2)) ? slots_left_r - SLOT_W'(2) : '0;
          end else begin
            acc0_nxt = acc1_r;
            acc1_nxt = acc_step1;
            slots_left_nxt = (slots_left_r != '0) ? slots_left_r - SLOT_W'(1) : '0;
          end
        end
      end

      default: state_nxt = FRAME_APPLY;
    endcase
  end

  // CREDITS
  logic                  queue_valid;
  logic                  queue_ready;
  logic     [BEAT_W-1:0] queue_data;
  tx_beat_t              queue_beat;

  // Credits count the beats up to the queue output, because the output slice has its own entries.
  assign beat_taken = queue_valid && queue_ready;
  assign inflight_nxt = inflight_r + CREDIT_W'(issue_header || issue_block) - CREDIT_W'(beat_taken);

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      state_r       <= FRAME_APPLY;
      inflight_r    <= '0;
      frame_mode_r  <= RESET_MODE;
      frame_chain_r <= 1'b0;
      prbs_frame_r  <= 1'b0;
      info_bits_r   <= '0;
      rows_r        <= '0;
      last_row_r    <= '0;
      row_r         <= '0;
      count_r       <= '0;
      gap_r         <= '0;
      slots_left_r  <= '0;
      acc0_r        <= '0;
      acc1_r        <= '0;
      next_sum_r    <= '0;
      bip_r         <= '0;
      s0_valid_r    <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      inflight_r    <= inflight_nxt;
      frame_mode_r  <= frame_mode_nxt;
      frame_chain_r <= frame_chain_nxt;
      prbs_frame_r  <= prbs_frame_nxt;
      info_bits_r   <= info_bits_nxt;
      rows_r        <= rows_nxt;
      last_row_r    <= last_row_nxt;
      row_r         <= row_nxt;
      count_r       <= count_nxt;
      gap_r         <= gap_nxt;
      slots_left_r  <= slots_left_nxt;
      acc0_r        <= acc0_nxt;
      acc1_r        <= acc1_nxt;
      next_sum_r    <= next_sum_nxt;
      bip_r         <= bip_nxt;
      s0_valid_r    <= issue_header || issue_block;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    oh_count_r  <= oh_count_nxt;
    oh_defect_r <= oh_defect_nxt;
    oh_uncorr_r <= oh_uncorr_nxt;
    oh_bip_r    <= oh_bip_nxt;
    oh_cfg_r    <= oh_cfg_nxt;
    s0_beat_r   <= s0_beat_nxt;
    s0_fields_r <= s0_fields_nxt;
    window_r    <= window_nxt;
    offset_r    <= offset_nxt;
    scr_r       <= scr_nxt;
  end

  // BEAT PIPELINE
  msn_frame_beat_pipe #(
      .INFO_W      (INFO_MAX),
      .WINDOW_WORDS(WINDOW_WORDS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_beat_pipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_srst      (i_srst),
      .i_valid     (s0_valid_r),
      .i_beat      (s0_beat_r),
      .i_fields    (s0_fields_r),
      .i_window    (window_r),
      .i_offset    (offset_r),
      .i_scr_state (scr_r),
      .o_beat_valid(queue_valid),
      .i_beat_ready(queue_ready),
      .o_beat_data (queue_data),
      .o_beat      (queue_beat)
  );

  // OUTPUT SLICE
  msn_beat_skid #(
      .WIDTH($bits(tx_beat_t) + BEAT_W)
  ) u_out_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(queue_valid),
      .o_ready(queue_ready),
      .i_data ({queue_beat, queue_data}),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data ({o_beat, o_beat_data})
  );

  // PRBS SOURCE
  msn_tx_prbs u_prbs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_pop  (prbs_frame_r ? pops : '0),
      .o_word (prbs_word)
  );

  // ASSERTIONS
  if (INFO_MIN < CLIENT_W || CLIENT_W - 1 + INFO_MAX > WINDOW_WORDS * CLIENT_W) begin : g_window_check
    $error("beat length does not fit the three-word window");
  end

`ifndef SYNTHESIS
  logic [SLOT_W:0] frame_pops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst || issue_header) frame_pops_r <= '0;
    else frame_pops_r <= frame_pops_r + (SLOT_W + 1)'(pops);
  end

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat_data
  ) && $stable(
      o_beat
  ));

  a_pop_within_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_pop <= POP_W'(i_head_valid[0]) + POP_W'(i_head_valid[0] && i_head_valid[1]));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   s0_valid_r && s0_beat_r.header |-> count_r <= slots_left_r
                   && count_r <= SLOT_W'(mode_count_max(
      frame_mode_r
  )));

  a_drain_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   s0_valid_r && s0_beat_r.header && s0_fields_r.drain != '0 |-> count_r == '0);

  a_frame_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   issue_block && last_beat |-> frame_pops_r + (SLOT_W + 1)'(pops)
                   == (SLOT_W + 1)'(count_r));

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   inflight_r <= CREDIT_W'(QUEUE_DEPTH));

  a_apply_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_cfg_apply |-> state_r == FRAME_APPLY && credit_ok && !o_drain);

  a_header_after_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) o_cfg_apply |=> issue_header);

  a_header_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   state_r == FRAME_HEADER |-> credit_ok);

  // The disable covers only the cycles in reset, so a check that reads the cycle before also
  // requires that cycle to be out of reset.
  // verilog_format: off
  a_apply_before_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   issue_header && $past(i_rst_n && !i_srst)
                   |-> $past(o_cfg_apply || !i_cfg_pending || o_drain));
  // verilog_format: on
`endif

endmodule
