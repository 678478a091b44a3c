// Identifiers, timing constants and per-block records of the HD decoder scheduler.
package msn_hd_sched_pkg;

  import msn_pkg::*;

  // WINDOW AND PAIR ENTRIES
  localparam int WINDOW_MIN = 5;
  localparam int WINDOW_MAX = 8;
  localparam int WIN_SLOTS = WINDOW_MAX + 1;  // block slots of the window store
  localparam int PAIR_ENTRIES = WINDOW_MAX + 2;  // pair entries of the syndrome store
  localparam int WIN_SLOT_W = $clog2(WIN_SLOTS);
  localparam int PAIR_ID_W = $clog2(PAIR_ENTRIES);
  localparam int AGES = WINDOW_MAX + 1;  // newest block at age 0, block 0 at age W - 1
  localparam int PAIR_IDX_W = $clog2(WINDOW_MAX);

  // SCHEDULE TIMING
  localparam int PERIOD_DELAY = 20;  // D_P
  localparam int ALIGN_LATENCY = 5;  // line word to the aligner's frame start
  localparam int OUT_OFFSET = 44;
  localparam int LINE_BITS = HD_LINE_W;
  localparam int TIMER_W = 12;

  // Period bookkeeping runs three cycles ahead of P(n), so the first slot of a period can issue
  // from registers in cycle P(n).
  localparam int TICK_LEAD = 3;
  localparam int FRAME_TO_TICK = PERIOD_DELAY - ALIGN_LATENCY - TICK_LEAD;
  localparam int CHECK_PHASE = TICK_LEAD + DECODE_LATENCY;
  localparam int OUT_PHASE_MIN = TICK_LEAD + OUT_OFFSET - PERIOD_DELAY;
  localparam int DUE_BASE = OUT_OFFSET - ALIGN_LATENCY - 1;  // due count loaded at the first beat

  typedef logic [WIN_SLOT_W-1:0] win_slot_t;
  typedef logic [PAIR_ID_W-1:0] pair_id_t;
  typedef logic [TIMER_W-1:0] timer_t;

  // RECORDS
  typedef struct packed {
    logic      valid;
    win_slot_t slot;
  } age_entry_t;

  typedef struct packed {
    logic     pair_exists;  // rows pair with the predecessor or with the all-zero block
    logic     zero_column;  // predecessor is the all-zero block
    logic     next_live;    // next pair entry still collects this block's columns
    logic     hdr_err;
    pair_id_t entry;        // pair entry of this block's rows
  } block_meta_t;

  typedef struct packed {
    logic      exists;
    logic      zero_column;
    win_slot_t slot;
    win_slot_t prev_slot;
    pair_id_t  entry;
    pair_id_t  prev;
    logic      prev_valid;
    pair_id_t  next;
    logic      next_valid;
  } pair_info_t;

  // ROTATING IDS
  function automatic win_slot_t win_slot_next(win_slot_t slot);
    return (slot == win_slot_t'(WIN_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic win_slot_t win_slot_prev(win_slot_t slot);
    return (slot == '0) ? win_slot_t'(WIN_SLOTS - 1) : slot - 1'b1;
  endfunction

  function automatic pair_id_t pair_id_next(pair_id_t entry);
    return (entry == pair_id_t'(PAIR_ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  function automatic pair_id_t pair_id_prev(pair_id_t entry);
    return (entry == '0) ? pair_id_t'(PAIR_ENTRIES - 1) : entry - 1'b1;
  endfunction

  // FRAME TIME TABLES
  // Built as constants at elaboration, so the divisions never reach logic.
  localparam int WINDOW_VALUES = 1 << WINDOW_W;

  typedef timer_t [NUM_M-1:0][WINDOW_VALUES-1:0] window_time_table_t;

  // ceil(W * T) with T = (128 + m^2) / 1280, for every value of the W field
  function automatic window_time_table_t window_time_table();
    window_time_table_t table_out;
    int frame_bits;
    for (int m_sel = 0; m_sel < NUM_M; m_sel++) begin
      frame_bits = HDR_W + int'(mode_m(m_sel_e'(m_sel))) ** 2;
      for (int w = 0; w < WINDOW_VALUES; w++) begin
        table_out[m_sel][w] = timer_t'((w * frame_bits + LINE_BITS - 1) / LINE_BITS);
      end
    end
    return table_out;
  endfunction

endpackage
