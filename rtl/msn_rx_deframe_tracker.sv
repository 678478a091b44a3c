// Receive header tracking.
module msn_rx_deframe_tracker
  import msn_pkg::*;
#(
    parameter bit BUILD_SD = 1'b0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_srst,
    input  logic                    i_sync,
    input  logic                    i_loss,
    input  logic                    i_frame_begin,
    input  logic                    i_frame_restart,
    input  m_sel_e                  i_frame_m_sel,
    input  logic                    i_frame_tag,
    input  logic                    i_hdr_valid,
    input  logic                    i_hdr_ok,
    // Reserved header bits are ignored on receive.
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_fields_t             i_hdr_fields,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    i_hdr_tag,
    output logic                    o_info_valid,
    output logic                    o_info_emit,
    output mode_t                   o_info_mode,
    output logic        [MFI_W-1:0] o_info_mfi,
    output logic                    o_info_chain_start,
    output logic                    o_info_linked,
    output logic                    o_info_hdr_err,
    output logic                    o_info_tag,
    output logic                    o_len_update,
    output m_sel_e                  o_len_m_sel,
    output logic                    o_hdr_err,
    output logic                    o_lom,
    output logic                    o_mode_change,
    output mode_t                   o_rx_mode,
    output logic                    o_rx_mode_valid
);

  localparam code_e BUILD_CODE = BUILD_SD ? CODE_SD : CODE_HD;
  localparam mode_t RESET_MODE = BUILD_SD ? MODE_RESET_SD : MODE_RESET;

  // PENDING FRAME
  logic pend_valid_r;
  logic pend_valid_nxt;
  m_sel_e pend_m_sel_r;
  m_sel_e pend_m_sel_nxt;
  logic pend_tag_r;
  logic pend_tag_nxt;
  logic pend_lost_r;  // sync dropped since the frame began
  logic pend_lost_nxt;

  // CHAIN STATE
  logic mode_valid_r;
  logic mode_valid_nxt;
  mode_t mode_r;
  mode_t mode_nxt;
  logic [MFI_W-1:0] mfi_r;
  logic [MFI_W-1:0] mfi_nxt;
  logic candidate_valid_r;  // a decoded index that disagreed, waiting for confirmation
  logic candidate_valid_nxt;
  logic [MFI_W-1:0] candidate_mfi_r;  // its index for the next frame
  logic [MFI_W-1:0] candidate_mfi_nxt;
  logic [DRAIN_W-1:0] drain_count_r;  // expected drain value of the next frame
  logic [DRAIN_W-1:0] drain_count_nxt;
  mode_t drain_mode_r;
  mode_t drain_mode_nxt;
  logic drain_confirmed_r;
  logic drain_confirmed_nxt;
  logic switch_r;  // the next frame is the first of drain_mode_r
  logic switch_nxt;
  logic announce_r;  // an unconfirmed countdown ended, drain_mode_r may start with the next frame
  logic announce_nxt;
  logic recover_valid_r;  // the last header decoded with a mode other than the receive mode
  logic recover_valid_nxt;
  mode_t recover_mode_r;
  mode_t recover_mode_nxt;
  logic [MFI_W-1:0] recover_mfi_r;  // its index for the next frame
  logic [MFI_W-1:0] recover_mfi_nxt;

  // DECISION
  logic lost;
  logic decide;
  logic in_sync;
  logic [MFI_W-1:0] expected_mfi;
  mode_t expected_mode;
  logic decoded;
  logic accepted;
  logic switch_take;
  logic recover_take;
  logic taken;
  logic [DRAIN_W-1:0] drain_value;

  logic info_valid_nxt;
  logic info_emit_nxt;
  mode_t info_mode_nxt;
  logic [MFI_W-1:0] info_mfi_nxt;
  logic info_chain_start_nxt;
  logic info_linked_nxt;
  logic info_hdr_err_nxt;
  logic len_update_nxt;
  logic hdr_err_nxt;
  logic lom_nxt;
  logic mode_change_nxt;

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    pend_m_sel_nxt = pend_m_sel_r;
    pend_tag_nxt = pend_tag_r;
    pend_lost_nxt = pend_lost_r;
    mode_valid_nxt = mode_valid_r;
    mode_nxt = mode_r;
    mfi_nxt = mfi_r;
    candidate_valid_nxt = candidate_valid_r;
    candidate_mfi_nxt = candidate_mfi_r;
    drain_count_nxt = drain_count_r;
    drain_mode_nxt = drain_mode_r;
    drain_confirmed_nxt = drain_confirmed_r;
    switch_nxt = switch_r;
    announce_nxt = announce_r;
    recover_valid_nxt = recover_valid_r;
    recover_mode_nxt = recover_mode_r;
    recover_mfi_nxt = recover_mfi_r;

    info_valid_nxt = 1'b0;
    info_emit_nxt = 1'b0;
    info_mode_nxt = mode_r;
    info_mfi_nxt = mfi_r;
    info_chain_start_nxt = 1'b0;
    info_linked_nxt = 1'b0;
    info_hdr_err_nxt = 1'b0;
    len_update_nxt = 1'b0;
    hdr_err_nxt = 1'b0;
    lom_nxt = 1'b0;
    mode_change_nxt = 1'b0;
    drain_value = '0;

    lost = i_loss || !i_sync;
    decide = i_hdr_valid && pend_valid_r;
    in_sync = !pend_lost_r && !lost;
    expected_mfi = mfi_r + MFI_W'(1);
    expected_mode = switch_r ? drain_mode_r : mode_r;
    decoded = i_hdr_ok && mode_valid(i_hdr_fields.mode) && (i_hdr_fields.mode.code == BUILD_CODE) &&
        (i_hdr_fields.mode.m_sel == pend_m_sel_r);
    accepted = decoded && (!mode_valid_r || (i_hdr_fields.mode == expected_mode));

    // A new mode without a confirmed countdown is taken on a second decoded header that agrees.
    switch_take = !accepted && announce_r && decoded && (i_hdr_fields.mode == drain_mode_r) &&
        i_hdr_fields.chain_start && (i_hdr_fields.mfi == expected_mfi);
    recover_take = !accepted && !switch_take && recover_valid_r && decoded &&
        (i_hdr_fields.mode == recover_mode_r) && (i_hdr_fields.mfi == recover_mfi_r);
    taken = accepted || switch_take || recover_take;

    // Decision for the frame whose header left the decoder.
    if (decide) begin
      pend_valid_nxt = 1'b0;
      info_valid_nxt = 1'b1;
      announce_nxt = 1'b0;
      recover_valid_nxt = 1'b0;
      if (in_sync) begin
        hdr_err_nxt = !taken;
        info_hdr_err_nxt = !taken;
        if (mode_valid_r || taken) begin
          info_emit_nxt = 1'b1;
          if (taken) begin
            info_mode_nxt = i_hdr_fields.mode;
            info_chain_start_nxt = i_hdr_fields.chain_start;
            candidate_valid_nxt = 1'b0;
            if (!mode_valid_r || recover_take) begin
              info_mfi_nxt = i_hdr_fields.mfi;
            end else if (i_hdr_fields.mfi == expected_mfi) begin
              info_mfi_nxt = expected_mfi;
              info_linked_nxt = !i_hdr_fields.chain_start && !switch_r;
            end else begin
              // A new index breaks the chain only when the next decoded header confirms it.
              lom_nxt = 1'b1;
              if (candidate_valid_r && (i_hdr_fields.mfi == candidate_mfi_r)) begin
                info_mfi_nxt = i_hdr_fields.mfi;
              end else begin
                info_mfi_nxt = expected_mfi;
                info_linked_nxt = !i_hdr_fields.chain_start && !switch_r;
                candidate_valid_nxt = 1'b1;
                candidate_mfi_nxt = i_hdr_fields.mfi + MFI_W'(1);
              end
            end

            // A recovery starts the countdown state afresh from its own header.
            if (switch_r || switch_take) begin
              drain_value = '0;
            end else if (drain_confirmed_r && !recover_take) begin
              drain_value = drain_count_r;
            end else if (i_hdr_fields.drain != '0) begin
              drain_value = i_hdr_fields.drain;
              drain_mode_nxt = i_hdr_fields.next_mode;
              drain_confirmed_nxt = !recover_take && (drain_count_r != '0) &&
                  (i_hdr_fields.drain == drain_count_r) && (i_hdr_fields.next_mode == drain_mode_r)
                  && mode_valid(i_hdr_fields.next_mode) &&
                  (i_hdr_fields.next_mode.code == BUILD_CODE);
            end
          end else begin
            info_mode_nxt = expected_mode;
            info_mfi_nxt = expected_mfi;
            info_chain_start_nxt = switch_r;
            info_linked_nxt = !switch_r;
            candidate_mfi_nxt = candidate_mfi_r + MFI_W'(1);
            drain_value = switch_r ? '0 : drain_count_r;
            if (decoded) begin
              recover_valid_nxt = 1'b1;
              recover_mode_nxt  = i_hdr_fields.mode;
              recover_mfi_nxt   = i_hdr_fields.mfi + MFI_W'(1);
            end
          end

          mode_valid_nxt = 1'b1;
          mode_nxt = info_mode_nxt;
          mfi_nxt = info_mfi_nxt;
          if (switch_r || switch_take || recover_take) begin
            mode_change_nxt = 1'b1;
            switch_nxt = 1'b0;
          end

          // The frame after drain 1 starts the new mode.
          drain_count_nxt = (drain_value > DRAIN_W'(1)) ? drain_value - DRAIN_W'(1) : '0;
          if (drain_value == DRAIN_W'(1)) begin
            if (drain_confirmed_nxt) begin
              switch_nxt = 1'b1;
              len_update_nxt = 1'b1;
            end else begin
              announce_nxt = 1'b1;
            end
            drain_confirmed_nxt = 1'b0;
          end else if (drain_value == '0) begin
            drain_confirmed_nxt = 1'b0;
          end
        end
      end
    end

    // A restart or a loss of sync ends the chain.
    if (i_frame_begin) begin
      pend_valid_nxt = 1'b1;
      pend_m_sel_nxt = i_frame_m_sel;
      pend_tag_nxt   = i_frame_tag;
      pend_lost_nxt  = 1'b0;
    end else if (lost) begin
      pend_lost_nxt = 1'b1;
    end

    if (lost || (i_frame_begin && i_frame_restart)) begin
      mode_valid_nxt = 1'b0;
      candidate_valid_nxt = 1'b0;
      drain_count_nxt = '0;
      drain_confirmed_nxt = 1'b0;
      switch_nxt = 1'b0;
      announce_nxt = 1'b0;
      recover_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) begin
      pend_valid_r      <= 1'b0;
      pend_m_sel_r      <= RESET_MODE.m_sel;
      pend_tag_r        <= 1'b0;
      pend_lost_r       <= 1'b0;
      mode_valid_r      <= 1'b0;
      mode_r            <= RESET_MODE;
      mfi_r             <= '0;
      candidate_valid_r <= 1'b0;
      candidate_mfi_r   <= '0;
      drain_count_r     <= '0;
      drain_mode_r      <= RESET_MODE;
      drain_confirmed_r <= 1'b0;
      switch_r          <= 1'b0;
      announce_r        <= 1'b0;
      recover_valid_r   <= 1'b0;
      recover_mode_r    <= RESET_MODE;
      recover_mfi_r     <= '0;
      o_info_valid      <= 1'b0;
      o_info_emit       <= 1'b0;
      o_info_tag        <= 1'b0;
      o_len_update      <= 1'b0;
      o_hdr_err         <= 1'b0;
      o_lom             <= 1'b0;
      o_mode_change     <= 1'b0;
    end else begin
      pend_valid_r      <= pend_valid_nxt;
      pend_m_sel_r      <= pend_m_sel_nxt;
      pend_tag_r        <= pend_tag_nxt;
      pend_lost_r       <= pend_lost_nxt;
      mode_valid_r      <= mode_valid_nxt;
      mode_r            <= mode_nxt;
      mfi_r             <= mfi_nxt;
      candidate_valid_r <= candidate_valid_nxt;
      candidate_mfi_r   <= candidate_mfi_nxt;
      drain_count_r     <= drain_count_nxt;
      drain_mode_r      <= drain_mode_nxt;
      drain_confirmed_r <= drain_confirmed_nxt;
      switch_r          <= switch_nxt;
      announce_r        <= announce_nxt;
      recover_valid_r   <= recover_valid_nxt;
      recover_mode_r    <= recover_mode_nxt;
      recover_mfi_r     <= recover_mfi_nxt;
      if (info_valid_nxt) begin
        o_info_valid <= 1'b1;
        o_info_emit  <= info_emit_nxt;
        o_info_tag   <= pend_tag_r;
      end
      o_len_update  <= len_update_nxt;
      o_hdr_err     <= hdr_err_nxt;
      o_lom         <= lom_nxt;
      o_mode_change <= mode_change_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_valid_nxt) begin
      o_info_mode        <= info_mode_nxt;
      o_info_mfi         <= info_mfi_nxt;
      o_info_chain_start <= info_chain_start_nxt;
      o_info_linked      <= info_linked_nxt;
      o_info_hdr_err     <= info_hdr_err_nxt;
    end
    if (len_update_nxt) o_len_m_sel <= drain_mode_nxt.m_sel;
  end

  always_comb begin
    o_rx_mode = mode_r;
    o_rx_mode_valid = mode_valid_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_header_of_pending_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_hdr_valid |-> pend_valid_r && i_hdr_tag == pend_tag_r);

  a_one_frame_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_frame_begin |-> !pend_valid_r || i_hdr_valid);

  a_switch_mode_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   switch_r |-> mode_valid_r && mode_valid(
      drain_mode_r
  ));

  a_recover_other_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   recover_valid_r |-> mode_valid_r && recover_mode_r != mode_r);

  a_one_way_to_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) announce_r |-> !switch_r);

  a_length_with_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst) o_len_update |-> switch_r);
`endif

endmodule
