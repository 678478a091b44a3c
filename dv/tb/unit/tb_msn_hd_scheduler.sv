// Unit testbench of the HD decoder scheduler against a cycle model.
module tb_msn_hd_scheduler;
  import msn_pkg::*;
  import msn_hd_sched_pkg::*;

  localparam int ENGINES = 64;
  localparam int MAX_FRAMES = 64;
  localparam longint MAX_CYCLES = 1_000_000;
  localparam longint FIRST_BEAT = 12;  // frame start word to the deframer's first beat
  localparam longint DECISION = 7;  // aligner frame start to the header decision, continuous line
  localparam longint CHECK_LATENCY = 3;
  localparam longint OUT_BEAT_DELAY = 4;  // output start to the first beat of the window model
  localparam longint DISCARD_SPAN = 20;
  localparam longint SPEC_D_P = 20;
  localparam longint SPEC_OFFSET = 44;
  localparam longint SPEC_L_D = 16;
  localparam longint ALIGN_DELAY = longint'(ALIGN_LATENCY);
  localparam longint TICK_AHEAD = longint'(TICK_LEAD);
  localparam longint FRAME_TICK = longint'(FRAME_TO_TICK);

  // DUT
  logic                                    clk = 1'b0;
  logic                                    rst_n;
  logic                                    srst = 1'b0;
  logic                                    frame_start;
  logic                                    hdr_decided;
  logic                                    sync;
  logic                                    loss;
  logic                                    beat_valid;
  rx_beat_t                                beat;
  logic                                    beat_hdr_err;
  logic      [LATENCY_W-1:0]               beat_stamp;
  logic      [ WINDOW_W-1:0]               cfg_window;
  logic      [    NUM_M-1:0][PASSES_W-1:0] cfg_passes;
  logic                                    cfg_wait;
  logic                                    ingest_valid;
  win_slot_t                               ingest_slot;
  pair_id_t                                ingest_entry;
  pair_id_t                                ingest_next_entry;
  logic                                    ingest_first;
  logic                                    ingest_clear;
  logic                                    issue_valid;
  pair_id_t                                issue_pair;
  pair_id_t                                issue_prev;
  logic                                    issue_prev_valid;
  pair_id_t                                issue_next;
  logic                                    issue_next_valid;
  win_slot_t                               issue_slot;
  win_slot_t                               issue_prev_slot;
  logic      [    ROW_W-1:0]               issue_first;
  m_sel_e                                  issue_m_sel;
  t_sel_e                                  issue_t_sel;
  logic                                    issue_zero_column;
  logic                                    issue_final_column;
  logic                                    check_valid;
  pair_id_t                                check_pair;
  logic      [    T_MAX-1:0]               check_synd_en;
  logic                                    check_done;
  logic                                    check_nonzero;
  logic                                    out_start;
  win_slot_t                               out_slot;
  mode_t                                   out_mode;
  logic                                    out_uncorrectable;
  logic                                    out_valid;
  rx_beat_t                                out_beat;
  logic                                    out_hdr_err;
  logic      [LATENCY_W-1:0]               out_stamp;
  logic                                    discard;
  win_slot_t                               discard_slot;
  logic                                    lof_frame;

  always #1 clk = ~clk;

  msn_hd_scheduler #(
      .E(ENGINES)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_srst              (srst),
      .i_frame_start       (frame_start),
      .i_sync              (sync),
      .i_loss              (loss),
      .i_beat_valid        (beat_valid),
      .i_beat              (beat),
      .i_beat_hdr_err      (beat_hdr_err),
      .i_beat_stamp        (beat_stamp),
      .i_mode_notice       (1'b0),
      .i_notice_mode       (MODE_RESET),
      .i_hdr_decided       (hdr_decided),
      .i_cfg_window        (cfg_window),
      .i_cfg_passes        (cfg_passes),
      .o_cfg_wait          (cfg_wait),
      .o_ingest_valid      (ingest_valid),
      .o_ingest_slot       (ingest_slot),
      .o_ingest_entry      (ingest_entry),
      .o_ingest_next_entry (ingest_next_entry),
      .o_ingest_first      (ingest_first),
      .o_ingest_clear      (ingest_clear),
      .o_issue_valid       (issue_valid),
      .o_issue_pair        (issue_pair),
      .o_issue_prev        (issue_prev),
      .o_issue_prev_valid  (issue_prev_valid),
      .o_issue_next        (issue_next),
      .o_issue_next_valid  (issue_next_valid),
      .o_issue_slot        (issue_slot),
      .o_issue_prev_slot   (issue_prev_slot),
      .o_issue_first       (issue_first),
      .o_issue_m_sel       (issue_m_sel),
      .o_issue_t_sel       (issue_t_sel),
      .o_issue_zero_column (issue_zero_column),
      .o_issue_final_column(issue_final_column),
      .o_check_valid       (check_valid),
      .o_check_pair        (check_pair),
      .o_check_synd_en     (check_synd_en),
      .i_check_valid       (check_done),
      .i_check_nonzero     (check_nonzero),
      .o_out_start         (out_start),
      .o_out_slot          (out_slot),
      .o_out_mode          (out_mode),
      .o_out_uncorrectable (out_uncorrectable),
      .i_out_valid         (out_valid),
      .i_out_beat          (out_beat),
      .o_out_hdr_err       (out_hdr_err),
      .o_out_stamp         (out_stamp),
      .o_discard           (discard),
      .o_discard_slot      (discard_slot),
      .o_lof_frame         (lof_frame)
  );

  // MODE AND TIMING HELPERS
  // Any value that differs between neighbouring blocks will do as a line stamp.
  function automatic logic [LATENCY_W-1:0] stamp_of(int frame);
    return LATENCY_W'(frame * 977 + 31);
  endfunction

  function automatic int m_of(m_sel_e m_sel);
    return 256 + 64 * int'(m_sel);
  endfunction

  function automatic int rows_of(m_sel_e m_sel);
    return (m_sel == M_256) ? 8 : (m_sel == M_320) ? 5 : 4;
  endfunction

  function automatic longint frame_bits(m_sel_e m_sel);
    return 128 + longint'(m_of(m_sel)) * m_of(m_sel);
  endfunction

  // ceil(W * T), T = (128 + m^2) / 1280
  function automatic longint window_cycles(int w, m_sel_e m_sel);
    return (longint'(w) * frame_bits(m_sel) + 1279) / 1280;
  endfunction

  // Pass order: odd k ascending, then even k ascending.
  function automatic int pair_of_sweep(int sweep, int w);
    int odd;
    odd = w / 2;
    return (sweep < odd) ? 2 * sweep + 1 : 2 * (sweep - odd) + 2;
  endfunction

  // FRAME PLAN
  typedef struct {
    longint c;            // cycle of the line word with the first header bit
    m_sel_e m_sel;
    t_sel_e t_sel;
    bit     fs;           // the aligner flags the frame start
    bit     loss;         // the aligner declares loss at this frame's alignment word
    bit     straddle;     // that word ends in the next line word, so the loss comes a cycle later
    bit     sync_on;      // sync returns with this frame
    bit     emitted;      // the deframer delivers the block
    bit     linked;
    bit     chain_start;
    bit     hdr_err;
    longint hdr_delay;    // a line gap splits the header, so its decision and block come later
  } frame_t;

  typedef struct {
    longint cycle;
    int     window;
    int     passes[NUM_M];
  } cfg_change_t;

  frame_t      fr                                       [MAX_FRAMES];
  int          nframes;
  longint      fb                                       [MAX_FRAMES];
  longint      lb                                       [MAX_FRAMES];
  int          nbeats                                   [MAX_FRAMES];
  cfg_change_t cfg_q                                    [         $];
  longint      scen_start = 0;
  longint      scen_end = 0;  // RX soft reset from here
  string       scen_name;

  // STIMULUS MAPS
  typedef struct {
    int frame;
    int index;
  } beat_ref_t;

  int        fs_at        [longint];
  int        decision_at  [longint];
  int        loss_at      [longint];
  int        sync_on_at   [longint];
  beat_ref_t beat_at      [longint];
  int        cfg_at       [longint];
  bit        check_resp_at[longint];
  beat_ref_t out_beat_at  [longint];

  // MODEL RESULTS
  typedef struct {
    int row;
    int col;
    int k;
    int first;
    bit final_column;
    bit zero_column;
    bit prev_valid;
    m_sel_e m_sel;
    t_sel_e t_sel;
  } issue_exp_t;

  typedef struct {
    int block;
    bit own;
  } check_exp_t;

  issue_exp_t exp_issue[longint];
  check_exp_t exp_check[longint];
  int exp_out[longint];
  int exp_discard[$];
  longint exp_discard_from;
  int exp_lof;
  longint w_change_cycle[$];
  int w_change_value[$];
  bit acc[MAX_FRAMES];
  bit eff_linked[MAX_FRAMES];
  longint next_dead_at[MAX_FRAMES];  // the next block took over the next pair entry
  int block_epoch[MAX_FRAMES];
  longint out_cycle[MAX_FRAMES];
  bit discarded[MAX_FRAMES];
  mode_t epoch_mode_of[MAX_FRAMES];

  // LEARNED IDS AND RESULTS
  int slot_of[MAX_FRAMES];
  int entry_of[MAX_FRAMES];
  int next_entry_of[MAX_FRAMES];
  bit uncorr[MAX_FRAMES];
  int out_block;  // block of the window model's beats
  int discards_seen;
  int lof_seen;

  // COVERAGE COUNTS
  int n_issue;
  int n_idle_expected;
  int n_trunc;
  int n_checks;
  int n_outs;
  int n_uncorr;
  int n_mark_next;
  int n_discards;
  int n_flywheel;
  int n_dropped;
  int n_cfg_wait;
  int n_zero_after_pair;

  // CONFIGURATION AT A CYCLE
  function automatic int cfg_index_at(longint t);
    int idx;
    idx = 0;
    foreach (cfg_q[i]) begin
      if (cfg_q[i].cycle <= t) idx = i;
    end
    return idx;
  endfunction

  // MODEL
  // Periods start at c(n+1) + D_P, or repeat c(L+1) - c(L) after a loss at frame L+1. Slots
  // follow the pass order and stop at the next period start. Block b is output at
  // max(c(b) + ceil(W T), c(b + W)) + OFFSET and checked at P(b + W - 1) + L_D. A mode change
  // at frame n ends the old window in c(n) + D_P. The period bookkeeping runs TICK_LEAD cycles
  // ahead of each period start, as in the design.
  task automatic run_model();
    int     epoch;
    bit     lost;
    bit     run;
    int     w_use;
    int     passes_use     [     NUM_M];
    mode_t  mode;
    longint last_tick;
    longint delta;
    bit     chain_ok;
    int     last_acc;
    bit     complete;
    int     complete_n;
    longint epoch_cycle;
    int     period_n;
    longint fs_cycle       [         $];
    int     fs_frame       [         $];
    longint last_fs;
    longint prev_fs;
    longint last_out;
    bit     switch_pending;
    mode_t  switch_mode;
    longint due            [MAX_FRAMES];

    epoch = 0;
    lost = 0;
    run = 0;
    w_use = cfg_q[0].window;
    passes_use = cfg_q[0].passes;
    mode = MODE_RESET;
    last_tick = 0;
    delta = 0;
    chain_ok = 0;
    last_acc = -1;
    complete = 0;
    complete_n = -1;
    epoch_cycle = -1;
    period_n = -1;
    last_fs = -100000;
    prev_fs = -100000;
    last_out = -100000;
    switch_pending = 0;
    switch_mode = MODE_RESET;
    exp_discard_from = -1;
    exp_lof = 0;
    w_change_cycle.delete();
    w_change_value.delete();
    w_change_cycle.push_back(scen_start);
    w_change_value.push_back(w_use);
    for (int n = 0; n < MAX_FRAMES; n++) begin
      acc[n] = 0;
      eff_linked[n] = 0;
      next_dead_at[n] = -1;
      block_epoch[n] = -1;
      out_cycle[n] = -1;
      discarded[n] = 0;
      due[n] = 0;
    end

    for (longint t = scen_start; t < scen_end; t++) begin
      bit empty;
      bit new_window;
      bit switch_now;
      bit tick;
      bit tick_real;
      bit tick_fly;
      bit lost_before;
      bit run_before;
      int ci;
      ci = cfg_index_at(t);
      lost_before = lost;
      run_before = run;
      tick_fly = run_before && lost_before && t == last_tick + delta;

      // live blocks: accepted, not discarded, output not started before this cycle
      empty = 1;
      for (int n = 0; n < nframes; n++) begin
        if (acc[n] && !discarded[n] && (out_cycle[n] < 0 || out_cycle[n] >= t)) empty = 0;
        if (acc[n] && out_cycle[n] >= 0 && out_cycle[n] < t && out_cycle[n] > last_out)
          last_out = out_cycle[n];
      end

      // first beats
      new_window = 0;
      switch_now = 0;
      for (int n = 0; n < nframes; n++) begin
        if (fr[n].emitted && fb[n] == t) begin
          bit    mode_change;
          mode_t bmode;
          bmode = '{t_sel: fr[n].t_sel, m_sel: fr[n].m_sel, code: CODE_HD};
          if (lost && !(empty && fr[n].c >= last_out)) begin
            chain_ok = 0;
            n_dropped++;
          end else begin
            mode_change = !empty && bmode != mode;
            new_window = empty;
            eff_linked[n] = fr[n].linked && chain_ok && !new_window && !mode_change;
            acc[n] = 1;
            epoch_mode_of[n] = bmode;
            due[n] = fr[n].c + window_cycles((new_window || mode_change) ? cfg_q[ci].window : w_use,
                                             bmode.m_sel) + SPEC_OFFSET;
            if (!eff_linked[n] && last_acc >= 0) next_dead_at[last_acc] = t;
            last_acc = n;
            chain_ok = 1;
            if (new_window) begin
              epoch++;
              epoch_cycle = t;
              w_use = cfg_q[ci].window;
              passes_use = cfg_q[ci].passes;
              mode = bmode;
              lost = 0;
              run = 1;
              last_tick = t;
              fs_cycle.delete();
              fs_frame.delete();
            end
            block_epoch[n] = mode_change ? epoch + 1 : epoch;
            if (mode_change) begin
              switch_mode = bmode;
              if (t - last_fs >= FRAME_TICK) switch_now = 1;
              else switch_pending = 1;
            end
          end
        end
      end

      // settings follow the configuration while the window is empty
      if (empty && !new_window) begin
        w_use = cfg_q[ci].window;
        passes_use = cfg_q[ci].passes;
      end

      // ticks, TICK_LEAD cycles ahead of the period start
      tick_real = 0;
      if (fs_cycle.size() != 0 && fs_cycle[0] + FRAME_TICK == t) begin
        tick_real = run && !lost;
        if (tick_real) period_n = fs_frame[0] - 1;
        void'(fs_cycle.pop_front());
        void'(fs_frame.pop_front());
      end
      if (tick_fly && !complete) exp_lof++;
      tick = (tick_real || tick_fly) && !new_window;
      if (tick) last_tick = t;

      // end of the old window at a mode change
      if (switch_now || (tick && switch_pending)) begin
        longint end_cycle;
        end_cycle = switch_now ? t + 1 : t + TICK_AHEAD;
        foreach (exp_issue[c]) begin
          if (c >= end_cycle) exp_issue.delete(c);
        end
        for (int b = 0; b < nframes; b++) begin
          if (acc[b] && block_epoch[b] == epoch && out_cycle[b] >= end_cycle) begin
            exp_out.delete(out_cycle[b]);
            foreach (exp_check[c]) begin
              if (c > t && exp_check[c].block == b) exp_check.delete(c);
            end
            out_cycle[b] = -1;
          end
        end
        for (int b = 0; b < nframes; b++) begin
          if (acc[b] && block_epoch[b] == epoch && out_cycle[b] < 0) begin
            discarded[b] = 1;
            exp_discard.push_back(b);
          end
        end
        exp_discard_from = t + 24;
        epoch++;
        w_use = cfg_q[ci].window;
        passes_use = cfg_q[ci].passes;
        mode = switch_mode;
        complete = 0;
        switch_pending = 0;
        tick = 0;
      end

      if (tick) begin
        longint p;
        int     groups;
        int     slots;
        int     b0;
        p = t + TICK_AHEAD;
        if (tick_fly) begin
          period_n++;
          n_flywheel++;
        end
        if (complete && complete_n != period_n)
          $fatal(1, "model: block %0d completes for period %0d", complete_n, period_n);
        complete = 0;
        if (cfg_q[ci].window == w_use) passes_use = cfg_q[ci].passes;

        // the new period truncates the last one
        foreach (exp_issue[c]) begin
          if (c >= p) begin
            exp_issue.delete(c);
            n_trunc++;
          end
        end

        // slots of period n
        groups = m_of(mode.m_sel) / ENGINES;
        slots  = passes_use[int'(mode.m_sel)] * (w_use - 1) * groups;
        for (int i = 0; i < slots; i++) begin
          int sweep;
          int k;
          int row;
          int col;
          bit exists;
          sweep = (i / groups) % (w_use - 1);
          k = pair_of_sweep(sweep, w_use);
          row = period_n - w_use + 1 + k;
          col = row - 1;
          exists = pair_exists(row, epoch, period_n);
          if (exists) begin
            issue_exp_t e;
            e.row = row;
            e.col = col;
            e.k = k;
            e.first = (i % groups) * ENGINES;
            e.final_column = k == 1;
            e.zero_column = fr[row].chain_start && !eff_linked[row];
            e.prev_valid = k >= 2 && !e.zero_column && pair_exists(row - 1, epoch, period_n);
            if (k >= 2 && e.zero_column && pair_exists(row - 1, epoch, period_n))
              n_zero_after_pair++;
            e.m_sel = mode.m_sel;
            e.t_sel = mode.t_sel;
            exp_issue[p+longint'(i)] = e;
          end else begin
            n_idle_expected++;
          end
        end

        // block 0: checks and output
        b0 = period_n - w_use + 1;
        if (b0 >= 0 && b0 < nframes && acc[b0] && block_epoch[b0] == epoch && !discarded[b0]) begin
          longint o;
          // a next block with the all-zero predecessor forms no pair with block 0
          if (pair_exists(b0 + 1, epoch, period_n) && !(fr[b0+1].chain_start && !eff_linked[b0+1]))
            exp_check[p+SPEC_L_D] = '{block: b0, own: 0};
          if (pair_exists(b0, epoch, period_n)) exp_check[p+SPEC_L_D+1] = '{block: b0, own: 1};
          o = p - SPEC_D_P + SPEC_OFFSET;
          if (due[b0] > o) o = due[b0];
          // the output waits for the header decision of the frame that opened the period
          if (tick_real) begin
            longint decided;
            decided = fr[period_n+1].c + ALIGN_DELAY + DECISION + fr[period_n+1].hdr_delay + 1;
            if (decided > o) o = decided;
          end
          out_cycle[b0] = o;
          exp_out[o] = b0;
        end
      end

      // last beats complete blocks; losses and frame starts
      for (int n = 0; n < nframes; n++) begin
        if (acc[n] && lb[n] == t && !discarded[n] && block_epoch[n] >= epoch) begin
          complete   = 1;
          complete_n = n;
        end
        if (fr[n].loss && fr[n].c + ALIGN_DELAY + longint'(fr[n].straddle) == t && !lost) begin
          lost  = 1;
          delta = (fs_cycle.size() != 0) ? last_fs - prev_fs : t - last_fs;
        end
        if (fr[n].fs && fr[n].c + ALIGN_DELAY == t) begin
          prev_fs = last_fs;
          last_fs = t;
          if (t != epoch_cycle) begin
            fs_cycle.push_back(t);
            fs_frame.push_back(n);
          end
        end
      end
      if (w_use != w_change_value[$]) begin
        w_change_cycle.push_back(t + 1);
        w_change_value.push_back(w_use);
      end
    end
  endtask

  // A pair exists when its row block is in the window with a pair to its predecessor, and that
  // predecessor is in the window too unless it is the all-zero block.
  function automatic bit pair_exists(int row, int epoch, int newest);
    if (row < 0 || row >= nframes || row > newest) return 0;
    if (!acc[row] || block_epoch[row] != epoch || discarded[row]) return 0;
    if (fr[row].chain_start && !eff_linked[row]) return 1;
    return row > 0 && eff_linked[row] && acc[row-1] && block_epoch[row-1] == epoch;
  endfunction

  // PLAN BUILDER
  int rand_offset;
  int gap_percent;

  // Frames from change_at on use the second mode, so the line cycles follow each frame's length.
  task automatic plan_frames(int count, m_sel_e m_sel, t_sel_e t_sel, int change_at = -1,
                             m_sel_e m_sel_new = M_512, t_sel_e t_sel_new = T_2);
    longint bitpos;
    longint gaps;
    nframes = count;
    bitpos = longint'(rand_offset);
    gaps = 0;
    for (int n = 0; n < count; n++) begin
      bit changed;
      changed = change_at >= 0 && n >= change_at;
      fr[n].m_sel = changed ? m_sel_new : m_sel;
      fr[n].t_sel = changed ? t_sel_new : t_sel;
      fr[n].fs = 1;
      fr[n].loss = 0;
      fr[n].straddle = 0;
      fr[n].sync_on = n == 0;
      fr[n].emitted = 1;
      fr[n].linked = n != 0 && n != change_at;
      fr[n].chain_start = n == 0 || n == change_at;
      fr[n].hdr_err = ($urandom % 8) == 0;
      fr[n].hdr_delay = 0;
      if (n > 0 && ($urandom % 100) < gap_percent) gaps += 1 + longint'($urandom) % 3;
      fr[n].c = scen_start + 40 + bitpos / 1280 + gaps;
      bitpos += frame_bits(fr[n].m_sel);
    end
  endtask

  task automatic split_header(int n, longint delay);
    fr[n].hdr_delay = delay;
    for (int k = n + 1; k < nframes; k++) fr[k].c += delay;
  endtask

  task automatic finish_plan();
    for (int n = 0; n < nframes; n++) begin
      longint span;
      span = (n + 1 < nframes) ? fr[n+1].c - fr[n].c : (frame_bits(fr[n].m_sel) + 1279) / 1280;
      span -= fr[n].hdr_delay;
      nbeats[n] = m_of(fr[n].m_sel) / rows_of(fr[n].m_sel);
      fb[n] = fr[n].c + FIRST_BEAT + fr[n].hdr_delay;
      lb[n] = fb[n] + (longint'(nbeats[n]) - 1) * span / longint'(nbeats[n]);
    end
    scen_end = fr[nframes-1].c + 400;
    fs_at.delete();
    decision_at.delete();
    loss_at.delete();
    sync_on_at.delete();
    beat_at.delete();
    cfg_at.delete();
    for (int n = 0; n < nframes; n++) begin
      if (fr[n].fs) fs_at[fr[n].c+ALIGN_DELAY] = n;
      if (fr[n].fs) decision_at[fr[n].c+ALIGN_DELAY+DECISION+fr[n].hdr_delay] = n;
      if (fr[n].loss) loss_at[fr[n].c+ALIGN_DELAY+longint'(fr[n].straddle)] = n;
      if (fr[n].sync_on) sync_on_at[fr[n].c+ALIGN_DELAY] = n;
      if (fr[n].emitted) begin
        for (int j = 0; j < nbeats[n]; j++) begin
          beat_at[fb[n]+longint'(j)*(lb[n]-fb[n])/(longint'(nbeats[n])-1)] = '{
              frame: n,
              index: j
          };
        end
      end
    end
    cfg_q[0].cycle = scen_start - 1;
    foreach (cfg_q[i]) cfg_at[cfg_q[i].cycle] = i;
  endtask

  function automatic cfg_change_t make_cfg(longint cycle, int window, int p256, int p320, int p384,
                                           int p448, int p512);
    cfg_change_t c;
    c.cycle = cycle;
    c.window = window;
    c.passes[0] = p256;
    c.passes[1] = p320;
    c.passes[2] = p384;
    c.passes[3] = p448;
    c.passes[4] = p512;
    return c;
  endfunction

  // SCENARIOS
  task automatic build_scenario(int index);
    cfg_q.delete();
    exp_issue.delete();
    exp_check.delete();
    exp_out.delete();
    exp_discard.delete();
    unique case (index)
      0: begin
        // m = 256, W = 7, 2 passes, a block without a pair, a new chain, passes change to 1
        scen_name   = "m256_w7";
        gap_percent = 20;
        plan_frames(40, M_256, T_2);
        fr[15].linked = 0;
        fr[25].linked = 0;
        fr[25].chain_start = 1;
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
        cfg_q.push_back(make_cfg(fr[30].c + ALIGN_DELAY, 7, 1, 2, 3, 3, 4));
      end
      1: begin
        scen_name   = "m512_w5";
        gap_percent = 10;
        plan_frames(22, M_512, T_3);
        cfg_q.push_back(make_cfg(0, 5, 2, 2, 3, 3, 4));
      end
      2: begin
        // three passes do not fit m = 256 at W = 7, so every period is cut short
        scen_name   = "m256_w7_truncated";
        gap_percent = 0;
        plan_frames(24, M_256, T_4);
        cfg_q.push_back(make_cfg(0, 7, 3, 2, 3, 3, 4));
      end
      3: begin
        // loss at frame 14, sync back at 18, blocks dropped until the window is empty
        scen_name   = "m512_w7_loss";
        gap_percent = 0;
        plan_frames(40, M_512, T_2);
        fr[14].loss = 1;
        for (int n = 14; n < 18; n++) begin
          fr[n].fs = 0;
          fr[n].emitted = 0;
        end
        fr[18].sync_on = 1;
        fr[18].linked  = 0;
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
      end
      4: begin        // m = 256 at W = 5, loss at frame 12 whose alignment word straddles two line words, so
        // its frame start is flagged first, and sync back at frame 14
        scen_name   = "m256_w5_loss";
        gap_percent = 10;
        plan_frames(36, M_256, T_3);
        fr[12].loss = 1;
        fr[12].straddle = 1;
        for (int n = 12; n < 14; n++) begin
          fr[n].fs = n == 12;
          fr[n].emitted = 0;
        end
        fr[14].sync_on = 1;
        fr[14].linked  = 0;
        cfg_q.push_back(make_cfg(0, 5, 3, 2, 3, 3, 4));
      end
      8: begin
        // Line gaps split two headers, one of the same mode and one of a new t at the same m,
        // so the output of the period each opens waits for its late header decision.
        scen_name   = "split_header";
        gap_percent = 0;
        plan_frames(34, M_256, T_2, 20, M_256, T_4);
        split_header(10, 50);
        split_header(20, 60);
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
      end
      5: begin
        // W = 7 to W = 5 waits for the mode change at frame 20 (m = 256 to m = 512)
        scen_name   = "mode_change";
        gap_percent = 0;
        plan_frames(34, M_256, T_2, 20, M_512, T_3);
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
        cfg_q.push_back(make_cfg(fr[8].c + ALIGN_DELAY, 5, 3, 2, 3, 3, 4));
      end
      6: begin
        // W = 8 fills all nine window slots, so each block shares its slot with the block output
        scen_name   = "m256_w8";
        gap_percent = 5;
        plan_frames(30, M_256, T_2);
        cfg_q.push_back(make_cfg(0, 8, 1, 1, 1, 1, 1));
      end
      9: begin
        // The receiver locks inside a chain and the far end restarts it in the same mode six
        // frames later, so the restart block follows a pair of the old chain in the window.
        scen_name   = "m256_w7_restart";
        gap_percent = 0;
        plan_frames(24, M_256, T_2);
        fr[0].chain_start = 0;
        fr[6].linked = 0;
        fr[6].chain_start = 1;
        fr[6].hdr_err = 0;
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
      end
      10: begin
        // Same-mode restarts after five and then seven frames of a chain
        scen_name   = "m320_w7_restart";
        gap_percent = 10;
        plan_frames(24, M_320, T_3);
        for (int n = 5; n < 13; n += 7) begin
          fr[n].linked = 0;
          fr[n].chain_start = 1;
          fr[n].hdr_err = 0;
        end
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
      end
      default: begin
        // RX soft reset in the middle of a run
        scen_name   = "m512_w7_srst";
        gap_percent = 0;
        plan_frames(24, M_512, T_4);
        cfg_q.push_back(make_cfg(0, 7, 2, 2, 3, 3, 4));
      end
    endcase
    finish_plan();
    if (index == 7) scen_end = fr[14].c + 77 + longint'($urandom) % 100;
    run_model();
    foreach (exp_issue[c]) begin
      if (c >= scen_end) exp_issue.delete(c);
    end
    foreach (exp_check[c]) begin
      if (c >= scen_end) exp_check.delete(c);
    end
    foreach (exp_out[c]) begin
      if (c >= scen_end) exp_out.delete(c);
    end
    foreach (fs_at[c]) begin
      if (c >= scen_end) fs_at.delete(c);
    end
    foreach (decision_at[c]) begin
      if (c >= scen_end) decision_at.delete(c);
    end
    foreach (loss_at[c]) begin
      if (c >= scen_end) loss_at.delete(c);
    end
    foreach (sync_on_at[c]) begin
      if (c >= scen_end) sync_on_at.delete(c);
    end
    foreach (beat_at[c]) begin
      if (c >= scen_end) beat_at.delete(c);
    end
    n_issue += exp_issue.num();
    n_checks += exp_check.num();
    n_outs += exp_out.num();
    n_discards += exp_discard.size();
  endtask

  // DRIVER
  longint                           cyc = 0;
  int                               cur_cfg;
  logic   [NUM_M-1:0][PASSES_W-1:0] passes_bits;

  task automatic drive(longint t);
    srst = t >= scen_end && t < scen_end + 8;
    in_srst = t >= scen_end && t < scen_end + 10;
    if (srst) sync = 1'b0;
    if (t == scen_end + 8) begin
      out_beat_at.delete();
      check_resp_at.delete();
    end
    frame_start = fs_at.exists(t);
    hdr_decided = decision_at.exists(t) && !srst;
    loss = loss_at.exists(t);
    if (loss_at.exists(t)) sync = 1'b0;
    if (sync_on_at.exists(t)) sync = 1'b1;
    if (cfg_at.exists(t)) begin
      cur_cfg = cfg_at[t];
      cfg_window = WINDOW_W'(cfg_q[cur_cfg].window);
      for (int i = 0; i < NUM_M; i++) passes_bits[i] = PASSES_W'(cfg_q[cur_cfg].passes[i]);
      cfg_passes = passes_bits;
    end
    beat_valid = beat_at.exists(t);
    beat = '0;
    beat_hdr_err = 1'b0;
    beat_stamp = LATENCY_W'($urandom);
    if (beat_valid) begin
      beat_ref_t r;
      frame_t    f;
      r = beat_at[t];
      f = fr[r.frame];
      beat.first = r.index == 0;
      beat.last = r.index == nbeats[r.frame] - 1;
      beat.linked = f.linked;
      beat.chain_start = f.chain_start;
      beat.mode = '{t_sel: f.t_sel, m_sel: f.m_sel, code: CODE_HD};
      beat.mfi = MFI_W'(r.frame);
      beat.row = ROW_W'(r.index * rows_of(f.m_sel));
      beat_hdr_err = f.hdr_err;
      beat_stamp = stamp_of(r.frame);
    end
    check_done = check_resp_at.exists(t);
    check_nonzero = check_done ? check_resp_at[t] : 1'b0;
    out_valid = out_beat_at.exists(t);
    out_beat = '0;
    if (out_valid) begin
      beat_ref_t r;
      r = out_beat_at[t];
      out_beat.first = r.index == 0;
      out_beat.last = r.index == nbeats[r.frame] - 1;
      out_beat.mode = epoch_mode_of[r.frame];
      out_beat.row = ROW_W'(r.index * rows_of(out_beat.mode.m_sel));
      out_block = r.frame;
    end
  endtask

  // CHECKER
  bit in_srst = 1'b0;

  task automatic check(longint t);
    // ingest
    if (beat_valid) begin
      beat_ref_t r;
      int        n;
      r = beat_at[t];
      n = r.frame;
      if (ingest_valid !== acc[n])
        $fatal(
            1, "%0d: beat %0d of block %0d ingest %b, model %b", t, r.index, n, ingest_valid, acc[n]
        );
      if (acc[n] && r.index == 0) begin
        if (!ingest_first) $fatal(1, "%0d: first beat not marked", t);
        if (ingest_clear !== !eff_linked[n])
          $fatal(1, "%0d: block %0d clear %b, linked %b", t, n, ingest_clear, eff_linked[n]);
        for (int b = 0; b < n; b++) begin
          if (acc[b] && slot_of[b] == int'(ingest_slot) && !discarded[b]
              && (out_cycle[b] < 0 || out_cycle[b] >= t))
            $fatal(1, "%0d: block %0d takes slot %0d of block %0d", t, n, ingest_slot, b);
        end
        if (eff_linked[n] && int'(ingest_entry) != next_entry_of[n-1])
          $fatal(
              1,
              "%0d: block %0d entry %0d, its predecessor collects columns in %0d",
              t,
              n,
              ingest_entry,
              next_entry_of[n-1]
          );
        slot_of[n] = int'(ingest_slot);
        entry_of[n] = int'(ingest_entry);
        next_entry_of[n] = int'(ingest_next_entry);
      end else if (acc[n]) begin
        if (int'(ingest_slot) != slot_of[n] || int'(ingest_entry) != entry_of[n])
          $fatal(
              1,
              "%0d: block %0d beat %0d slot %0d entry %0d, first beat had %0d %0d",
              t,
              n,
              r.index,
              ingest_slot,
              ingest_entry,
              slot_of[n],
              entry_of[n]
          );
      end
    end else if (ingest_valid) begin
      $fatal(1, "%0d: ingest without a beat", t);
    end

    // issue
    if (issue_valid && issue_zero_column && issue_prev_valid)
      $fatal(1, "%0d: pair with a zero predecessor names predecessor entry %0d", t, issue_prev);
    if (exp_issue.exists(t)) begin
      issue_exp_t e;
      bit         next_valid;
      e = exp_issue[t];
      next_valid = !(next_dead_at[e.row] >= 0 && next_dead_at[e.row] <= t - 2);
      if (!issue_valid) $fatal(1, "%0d: slot of pair %0d (block %0d) not issued", t, e.k, e.row);
      if (int'(issue_slot) != slot_of[e.row] || int'(issue_pair) != entry_of[e.row] ||
          int'(issue_first) != e.first || issue_final_column !== e.final_column ||
          issue_zero_column !== e.zero_column || issue_m_sel != e.m_sel || issue_t_sel != e.t_sel)
        $fatal(
            1,
            "%0d: pair %0d block %0d first %0d: issue slot %0d entry %0d first %0d final %b zero %b, expected %0d %0d %0d %b %b",
            t,
            e.k,
            e.row,
            e.first,
            issue_slot,
            issue_pair,
            issue_first,
            issue_final_column,
            issue_zero_column,
            slot_of[e.row],
            entry_of[e.row],
            e.first,
            e.final_column,
            e.zero_column
        );
      if (issue_prev_valid !== e.prev_valid || (e.prev_valid && int'(issue_prev) != entry_of[e.col]))
        $fatal(
            1,
            "%0d: pair %0d predecessor %0d valid %b, expected %0d %b",
            t,
            e.k,
            issue_prev,
            issue_prev_valid,
            entry_of[e.col],
            e.prev_valid
        );
      if (!e.zero_column && int'(issue_prev_slot) != slot_of[e.col])
        $fatal(
            1,
            "%0d: pair %0d predecessor slot %0d, expected %0d",
            t,
            e.k,
            issue_prev_slot,
            slot_of[e.col]
        );
      if (issue_next_valid !== next_valid || int'(issue_next) != next_entry_of[e.row])
        $fatal(
            1,
            "%0d: pair %0d next %0d valid %b, expected %0d %b",
            t,
            e.k,
            issue_next,
            issue_next_valid,
            next_entry_of[e.row],
            next_valid
        );
    end else if (issue_valid) begin
      $fatal(1, "%0d: unexpected issue, slot %0d first %0d", t, issue_slot, issue_first);
    end

    // check requests
    if (exp_check.exists(t)) begin
      check_exp_t e;
      int         want;
      bit         nz;
      e = exp_check[t];
      want = e.own ? entry_of[e.block] : next_entry_of[e.block];
      if (!check_valid || int'(check_pair) != want)
        $fatal(
            1,
            "%0d: check of block %0d (%s pair) valid %b entry %0d, expected %0d",
            t,
            e.block,
            e.own ? "own" : "next",
            check_valid,
            check_pair,
            want
        );
      for (int s = 0; s < T_MAX; s++) begin
        if (check_synd_en[s] !== (s < int'(mode_t_value(epoch_mode_of[e.block].t_sel))))
          $fatal(1, "%0d: check syndrome enables %b", t, check_synd_en);
      end
      nz = ($urandom % 4) == 0;
      check_resp_at[t+CHECK_LATENCY] = nz;
      if (nz) uncorr[e.block] = 1;
    end else if (check_valid) begin
      $fatal(1, "%0d: unexpected check of entry %0d", t, check_pair);
    end

    // output start
    if (exp_out.exists(t)) begin
      int b;
      b = exp_out[t];
      if (!out_start || int'(out_slot) != slot_of[b])
        $fatal(
            1,
            "%0d: output of block %0d (slot %0d) start %b slot %0d",
            t,
            b,
            slot_of[b],
            out_start,
            out_slot
        );
      // A header error marks the block whatever its syndromes, and so does one in the next
      // block when that block pairs with this one.
      if (fr[b].hdr_err) uncorr[b] = 1;
      if (b + 1 < nframes && acc[b+1] && eff_linked[b+1] && fr[b+1].hdr_err) begin
        uncorr[b] = 1;
        n_mark_next++;
      end
      if (out_uncorrectable !== uncorr[b] || out_mode != epoch_mode_of[b])
        $fatal(
            1,
            "%0d: block %0d uncorrectable %b mode %h, expected %b %h",
            t,
            b,
            out_uncorrectable,
            out_mode,
            uncorr[b],
            epoch_mode_of[b]
        );
      if (uncorr[b]) n_uncorr++;
      for (int j = 0; j < nbeats[b]; j++)
      out_beat_at[t+OUT_BEAT_DELAY+longint'(j)] = '{frame: b, index: j};
    end else if (out_start) begin
      $fatal(1, "%0d: unexpected output start of slot %0d", t, out_slot);
    end
    if (out_valid && out_beat.first && out_stamp != stamp_of(out_block))
      $fatal(
          1,
          "%0d: stamp %0d with the first beat of block %0d, expected %0d",
          t,
          out_stamp,
          out_block,
          stamp_of(
              out_block
          )
      );
    if (out_valid && out_hdr_err !== fr[out_block].hdr_err)
      $fatal(
          1,
          "%0d: header error %b on a beat of block %0d, expected %b",
          t,
          out_hdr_err,
          out_block,
          fr[out_block].hdr_err
      );

    // mode change
    if (discard) begin
      int found;
      found = -1;
      if (exp_discard_from < 0 || t < exp_discard_from || t > exp_discard_from + DISCARD_SPAN)
        $fatal(1, "%0d: discard of slot %0d outside a mode change", t, discard_slot);
      foreach (exp_discard[i]) begin
        if (slot_of[exp_discard[i]] == int'(discard_slot)) found = i;
      end
      if (found < 0) $fatal(1, "%0d: discard of slot %0d, not an old block", t, discard_slot);
      exp_discard.delete(found);
      discards_seen++;
    end

    // W in use changes only with an empty window
    if (t >= scen_start && t < scen_end) begin
      int w;
      w = w_change_value[0];
      foreach (w_change_cycle[i]) begin
        if (w_change_cycle[i] <= t) w = w_change_value[i];
      end
      if (cfg_wait !== (int'(cfg_window) != w))
        $fatal(
            1,
            "%0d: RX_CFG_WAIT %b with W %0d configured and %0d in use",
            t,
            cfg_wait,
            cfg_window,
            w
        );
      if (cfg_wait) n_cfg_wait++;
    end

    if (lof_frame) lof_seen++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      cyc++;
      drive(cyc);
    end
  end

  // +trace prints the schedule of every cycle
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n)
      $display(
          "%0d: tick %b real %b fs %b beat %b first %b ingest %b slot %b issue %b k %0d first %0d exp %b out %b ck %b lof %b lost %b",
          cyc,
          u_dut.tick,
          u_dut.tick_real,
          frame_start,
          beat_valid,
          beat.first,
          ingest_valid,
          u_dut.slot_cycle,
          issue_valid,
          u_dut.slot_pair,
          issue_first,
          exp_issue.exists(
              cyc
          ),
          out_start,
          check_valid,
          lof_frame,
          u_dut.lost
      );
    if (rst_n && !srst && !in_srst) check(cyc);
    // Registered outputs may still show the cycle before the reset in its first cycle.
    if (rst_n && (srst || in_srst) && cyc > scen_end) begin
      if (issue_valid || ingest_valid || out_start || check_valid || discard)
        $fatal(1, "%0d: activity in reset", cyc);
    end
    if (cyc > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);
  end

  // RUN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    rst_n = 1'b0;
    sync = 1'b0;
    cfg_window = 4'd7;
    cfg_passes = 20'h4_3322;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int sc = 0; sc < 11; sc++) begin
      int lof_before;
      @(negedge clk);
      scen_start  = cyc + 2;
      rand_offset = int'($urandom % 1280);
      for (int n = 0; n < MAX_FRAMES; n++) uncorr[n] = 0;
      discards_seen = 0;
      lof_before = lof_seen;
      build_scenario(sc);
      $display("scenario %s: %0d frames, cycles %0d to %0d, %0d slots, %0d checks, %0d outputs",
               scen_name, nframes, scen_start, scen_end, exp_issue.num(), exp_check.num(),
               exp_out.num());
      while (cyc < scen_end - 1) @(posedge clk);
      if (exp_discard.size() != 0)
        $fatal(1, "scenario %s: %0d discards missing", scen_name, exp_discard.size());
      if (lof_seen - lof_before != exp_lof)
        $fatal(
            1,
            "scenario %s: %0d LOF frames, expected %0d",
            scen_name,
            lof_seen - lof_before,
            exp_lof
        );
      // RX soft reset between scenarios
      while (cyc < scen_end + 10) @(posedge clk);
    end

    $display("issued slots %0d, idle slots %0d, truncated %0d, checks %0d, outputs %0d", n_issue,
             n_idle_expected, n_trunc, n_checks, n_outs);
    $display("uncorrectable %0d, discards %0d, flywheel periods %0d, dropped blocks %0d", n_uncorr,
             n_discards, n_flywheel, n_dropped);
    $display("cycles with RX_CFG_WAIT %0d, blocks marked for the next header error %0d",
             n_cfg_wait, n_mark_next);
    $display("slots of a chain-start pair after a pair of the old chain %0d", n_zero_after_pair);
    if (n_trunc == 0 || n_idle_expected == 0 || n_discards == 0 || n_flywheel == 0 ||
        n_dropped == 0 || n_uncorr == 0 || n_cfg_wait == 0 || n_mark_next == 0 ||
        n_zero_after_pair == 0)
      $fatal(1, "a case of the plan was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
