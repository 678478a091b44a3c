// Frame and beat bookkeeping of the receive deframer, one step per valid line word.
module msn_rx_deframe_ctrl
  import msn_pkg::*;
#(
    parameter  int     LINE_W   = HD_LINE_W,
    parameter  m_sel_e RESET_M  = M_512,
    localparam int     SHIFT_W  = 11,         // word placement in the assembly window, 0 to 2047
    localparam int     OFFSET_W = 11          // header field position in the extraction window
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_srst,
    input  logic                    i_valid,
    input  logic                    i_frame_start,
    input  logic   [LINE_POS_W-1:0] i_frame_pos,
    input  logic                    i_sync,
    input  m_sel_e                  i_m_sel,
    input  logic                    i_len_update,
    input  m_sel_e                  i_len_m_sel,
    output logic                    o_step_valid,
    output logic   [   SHIFT_W-1:0] o_step_shift,
    output logic                    o_step_restart,
    output logic                    o_step_beat,
    output logic                    o_step_header,
    output m_sel_e                  o_step_m_sel,
    output logic   [     ROW_W-1:0] o_step_row,
    output logic                    o_step_first,
    output logic                    o_step_last,
    output logic                    o_step_tag,
    output logic                    o_hdr_take,
    output logic   [  OFFSET_W-1:0] o_hdr_offset,
    output logic                    o_frame_begin,
    output logic                    o_frame_restart,
    output m_sel_e                  o_frame_m_sel,
    output logic                    o_frame_tag,
    output logic                    o_start_unexpected
);

  localparam int FILL_W = 12;
  localparam int HDR_IN_WORD_MAX = LINE_W - HDR_W;  // last start that keeps the header in one word
  localparam int FIELD_BASE = HDR_W - 1;  // extraction offset of a header starting at bit 0

  // MODE TABLES
  function automatic logic [NUM_M-1:0][FILL_W-1:0] beat_bits_table();
    logic [NUM_M-1:0][FILL_W-1:0] sizes;
    for (int i = 0; i < NUM_M; i++) sizes[i] = FILL_W'(mode_beat_bits(m_sel_e'(i)));
    return sizes;
  endfunction

  function automatic logic [NUM_M-1:0][ROW_W-1:0] rows_table();
    logic [NUM_M-1:0][ROW_W-1:0] rows;
    for (int i = 0; i < NUM_M; i++) rows[i] = ROW_W'(mode_rows_per_beat(m_sel_e'(i)));
    return rows;
  endfunction

  function automatic logic [NUM_M-1:0][M_W-1:0] m_table();
    logic [NUM_M-1:0][M_W-1:0] sizes;
    for (int i = 0; i < NUM_M; i++) sizes[i] = M_W'(mode_m(m_sel_e'(i)));
    return sizes;
  endfunction

  localparam logic [NUM_M-1:0][FILL_W-1:0] BEAT_BITS = beat_bits_table();
  localparam logic [NUM_M-1:0][ROW_W-1:0] ROWS_PER_BEAT = rows_table();
  localparam logic [NUM_M-1:0][M_W-1:0] M_VALUE = m_table();

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_HEADER,
    PHASE_BLOCK
  } phase_e;

  phase_e              phase_r;
  phase_e              phase_nxt;
  logic   [FILL_W-1:0] fill_r;  // header bits or beat bits held in the assembly window
  logic   [FILL_W-1:0] fill_nxt;
  logic   [ ROW_W-1:0] row_r;
  logic   [ ROW_W-1:0] row_nxt;
  m_sel_e              frame_m_sel_r;
  m_sel_e              frame_m_sel_nxt;
  m_sel_e              next_m_sel_r;
  m_sel_e              next_m_sel_nxt;
  logic                tag_r;
  logic                tag_nxt;
  logic                await_r;  // the next frame is due at bit 0 of the next word
  logic                await_nxt;

  // FRAME GEOMETRY
  logic   [FILL_W-1:0] beat_bits;
  logic   [ ROW_W-1:0] rows_per_beat;
  logic   [   M_W-1:0] frame_m;
  logic   [FILL_W-1:0] total;
  logic   [FILL_W-1:0] next_start;
  logic                beat_done;
  logic                last_beat;
  logic                start_at_next;
  logic                start_expected;

  always_comb begin
    beat_bits = BEAT_BITS[frame_m_sel_r];
    rows_per_beat = ROWS_PER_BEAT[frame_m_sel_r];
    frame_m = M_VALUE[frame_m_sel_r];
    total = fill_r + FILL_W'(LINE_W);
    beat_done = total >= beat_bits;
    last_beat = (M_W'(row_r) + M_W'(rows_per_beat)) == frame_m;
    next_start = beat_bits - fill_r;
    start_at_next = i_frame_start && i_sync && (FILL_W'(i_frame_pos) == next_start);
    start_expected = (phase_r == PHASE_BLOCK) && beat_done && last_beat && (next_start < FILL_W'(LINE_W));
  end

  // STEP
  always_comb begin
    phase_nxt = phase_r;
    fill_nxt = fill_r;
    row_nxt = row_r;
    frame_m_sel_nxt = frame_m_sel_r;
    next_m_sel_nxt = i_len_update ? i_len_m_sel : next_m_sel_r;
    tag_nxt = tag_r;
    await_nxt = await_r;

    o_step_valid = 1'b0;
    o_step_shift = fill_r[SHIFT_W-1:0];
    o_step_restart = 1'b0;
    o_step_beat = 1'b0;
    o_step_header = 1'b0;
    o_hdr_take = 1'b0;
    o_hdr_offset = '0;
    o_frame_begin = 1'b0;
    o_frame_restart = 1'b0;

    if (i_valid) begin
      unique case (phase_r)
        PHASE_IDLE: begin
          if (i_frame_start && i_sync) begin
            o_step_valid = 1'b1;
            o_step_restart = 1'b1;
            o_step_shift = SHIFT_W'(LINE_W - int'(i_frame_pos));
            o_frame_begin = 1'b1;
            o_frame_restart = 1'b1;
            tag_nxt = !tag_r;
            frame_m_sel_nxt = i_m_sel;
            next_m_sel_nxt = i_m_sel;
            row_nxt = '0;
            if (int'(i_frame_pos) <= HDR_IN_WORD_MAX) begin
              o_step_header = 1'b1;
              o_hdr_take = 1'b1;
              o_hdr_offset = OFFSET_W'(int'(i_frame_pos) + FIELD_BASE);
              phase_nxt = PHASE_BLOCK;
              fill_nxt = FILL_W'(HDR_IN_WORD_MAX - int'(i_frame_pos));
            end else begin
              phase_nxt = PHASE_HEADER;
              fill_nxt  = FILL_W'(LINE_W - int'(i_frame_pos));
            end
          end
        end

        PHASE_HEADER: begin
          if (await_r && !(i_frame_start && i_sync && i_frame_pos == '0)) begin
            phase_nxt = PHASE_IDLE;
            await_nxt = 1'b0;
          end else begin
            if (await_r) begin
              o_frame_begin = 1'b1;
              tag_nxt = !tag_r;
              frame_m_sel_nxt = next_m_sel_r;
            end
            o_step_valid = 1'b1;
            o_step_header = 1'b1;
            o_hdr_take = 1'b1;
            o_hdr_offset = OFFSET_W'(FIELD_BASE - int'(fill_r));
            phase_nxt = PHASE_BLOCK;
            fill_nxt = fill_r + FILL_W'(HDR_IN_WORD_MAX);
            row_nxt = '0;
            await_nxt = 1'b0;
          end
        end

        PHASE_BLOCK: begin
          o_step_valid = 1'b1;
          if (!beat_done) begin
            fill_nxt = total;
          end else begin
            o_step_beat = 1'b1;
            fill_nxt = total - beat_bits;
            row_nxt = row_r + rows_per_beat;
            if (last_beat) begin
              row_nxt = '0;
              if (next_start == FILL_W'(LINE_W)) begin
                phase_nxt = PHASE_HEADER;
                await_nxt = 1'b1;
              end else if (start_at_next) begin
                o_frame_begin = 1'b1;
                tag_nxt = !tag_r;
                frame_m_sel_nxt = next_m_sel_r;
                if (next_start <= FILL_W'(HDR_IN_WORD_MAX)) begin
                  o_step_header = 1'b1;
                  o_hdr_take = 1'b1;
                  o_hdr_offset = OFFSET_W'(next_start + FILL_W'(FIELD_BASE));
                  fill_nxt = total - beat_bits - FILL_W'(HDR_W);
                end else begin
                  phase_nxt = PHASE_HEADER;
                end
              end else begin
                // The aligner left sync or moved, so wait for its next frame start.
                phase_nxt = PHASE_IDLE;
              end
            end
          end
        end

        default: phase_nxt = PHASE_IDLE;
      endcase
    end

    o_step_m_sel = frame_m_sel_r;
    o_step_row = row_r;
    o_step_first = row_r == '0;
    o_step_last = last_beat;
    o_step_tag = tag_r;
    o_frame_m_sel = frame_m_sel_nxt;
    o_frame_tag = tag_nxt;
    o_start_unexpected = i_valid && i_frame_start && (phase_r != PHASE_IDLE)
        && !(start_expected && start_at_next) && !(await_r && i_frame_pos == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      phase_r       <= PHASE_IDLE;
      fill_r        <= '0;
      row_r         <= '0;
      frame_m_sel_r <= RESET_M;
      next_m_sel_r  <= RESET_M;
      tag_r         <= 1'b0;
      await_r       <= 1'b0;
    end else begin
      phase_r       <= phase_nxt;
      fill_r        <= fill_nxt;
      row_r         <= row_nxt;
      frame_m_sel_r <= frame_m_sel_nxt;
      next_m_sel_r  <= next_m_sel_nxt;
      tag_r         <= tag_nxt;
      await_r       <= await_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_valid && i_frame_start |-> int'(i_frame_pos) < LINE_W);

  a_beat_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   phase_r == PHASE_BLOCK |-> fill_r < beat_bits);

  a_header_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   phase_r == PHASE_HEADER |-> fill_r < FILL_W'(HDR_W));

  a_await_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   await_r |-> phase_r == PHASE_HEADER && fill_r == '0);
`endif

endmodule
