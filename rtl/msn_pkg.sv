// Shared types, line-format constants and mode table for both builds.
package msn_pkg;

  // CLIENT AND LINE
  localparam int CLIENT_W = 1024;
  localparam int HD_LINE_W = 1280;
  localparam int SD_LINE_SAMPLES = 640;
  localparam int SD_SAMPLE_W = 3;
  localparam int SD_RX_LINE_W = SD_LINE_SAMPLES * SD_SAMPLE_W;
  localparam int LINE_POS_W = 11;  // bit offset inside a line word

  // FRAME
  localparam int HDR_W = 128;
  localparam int ALIGN_W = 64;
  localparam logic [ALIGN_W-1:0] ALIGN_WORD = 64'h855E_AFFD_8042_8E3A;  // bit 0 first on the line
  localparam int OH_W = 256;
  localparam int MFI_W = 8;
  localparam int DRAIN_FRAMES = 8;
  localparam int DRAIN_W = 4;

  // HEADER FIELD CODE (extended BCH(63,45) over GF(2^6), x^6 + x + 1)
  localparam int HDR_FIELD_W = 45;
  localparam int HDR_BCH_PAR_W = 18;
  localparam int HDR_GF_M = 6;
  localparam logic [HDR_GF_M:0] HDR_GF_POLY = 7'h43;
  localparam logic [HDR_BCH_PAR_W:0] HDR_GEN_POLY = 19'h782CF;

  // HD COMPONENT CODE (extended BCH over GF(2^10), x^10 + x^3 + 1)
  localparam int GF_M = 10;
  localparam logic [GF_M:0] GF_POLY = 11'h409;
  localparam int M_MIN = 256;
  localparam int M_MAX = 512;
  localparam int M_W = 10;  // holds m up to 512
  localparam int ROW_W = 9;  // row or column index inside a block
  localparam int T_MIN = 2;
  localparam int T_MAX = 4;
  localparam int DECODE_LATENCY = 16;  // L_D, issue to commit of a decoder slot
  localparam int BCH_PAR_MAX = GF_M * T_MAX;
  localparam int PAR_MAX = BCH_PAR_MAX + 1;
  localparam int SYND_W = GF_M * T_MAX + 1;  // S1, S3, S5, S7 and overall parity
  localparam logic [20:0] GEN_POLY_T2 = 21'h10_1877;
  localparam logic [30:0] GEN_POLY_T3 = 31'h50A9_1113;
  localparam logic [40:0] GEN_POLY_T4 = 41'h182_EBE9_1E9B;

  // SD COMPONENT CODE (extended BCH(256,239) over GF(2^8), x^8 + x^4 + x^3 + x^2 + 1)
  localparam int SD_GF_M = 8;
  localparam logic [SD_GF_M:0] SD_GF_POLY = 9'h11D;
  localparam logic [16:0] SD_GEN_POLY = 17'h1_6F63;
  localparam int SD_N = 256;
  localparam int SD_K = 239;
  localparam int SD_SLOTS = 55;
  localparam int SD_MIN_FRAME_CYCLES = 124;

  // SCRAMBLER AND TEST PATTERN
  localparam int SCR_LEN = 23;  // x^23 + x^18 + 1, seeded with all ones at each frame
  localparam int SCR_TAP = 18;
  localparam int PRBS_LEN = 31;  // x^31 + x^28 + 1
  localparam int PRBS_TAP = 28;

  // INTERNAL BLOCK BEATS
  localparam int BEAT_W = 2048;
  localparam int SD_SOFT_BEAT_W = BEAT_W * SD_SAMPLE_W;  // sample k at [3k+2:3k]
  localparam int BEAT_BITS_W = 12;
  localparam int BEAT_ROWS_MAX = 8;
  localparam int SLOT_W = 8;  // payload slot index and payload count
  localparam int FIFO_LEVEL_W = 10;

  // MODES
  typedef enum logic {
    CODE_HD = 1'b0,
    CODE_SD = 1'b1
  } code_e;

  typedef enum logic [2:0] {
    M_256 = 3'd0,
    M_320 = 3'd1,
    M_384 = 3'd2,
    M_448 = 3'd3,
    M_512 = 3'd4
  } m_sel_e;

  typedef enum logic [1:0] {
    T_2 = 2'd0,
    T_3 = 2'd1,
    T_4 = 2'd2
  } t_sel_e;

  typedef struct packed {
    t_sel_e t_sel;
    m_sel_e m_sel;
    code_e  code;
  } mode_t;

  localparam mode_t MODE_RESET = '{t_sel: T_2, m_sel: M_512, code: CODE_HD};
  localparam mode_t MODE_RESET_SD = '{t_sel: T_2, m_sel: M_256, code: CODE_SD};

  // HEADER FIELDS (bit 0 is header bit 64)
  typedef struct packed {
    logic [19:0]        reserved;
    mode_t              next_mode;
    logic [DRAIN_W-1:0] drain;
    logic               chain_start;
    mode_t              mode;
    logic [MFI_W-1:0]   mfi;
  } hdr_fields_t;

  // OVERHEAD (bit 0 is information bit 0)
  typedef struct packed {
    logic [175:0]      reserved;
    logic [31:0]       user;
    logic [7:0]        config_echo;
    logic [7:0]        bip8;
    logic [5:0]        alarm_reserved;
    logic              remote_uncorrectable;
    logic              remote_defect;
    logic [SLOT_W-1:0] count_copy2;
    logic [SLOT_W-1:0] count_copy1;
    logic [SLOT_W-1:0] count;
  } overhead_t;

  // TX BEAT SIDEBAND
  typedef struct packed {
    logic             header;       // beat holds the 128 header bits
    logic             last;         // last beat of the block
    logic             chain_start;  // block follows an all-zero predecessor
    mode_t            mode;
    logic [ROW_W-1:0] row;          // first row of the beat
  } tx_beat_t;

  // RX BLOCK SIDEBAND
  typedef struct packed {
    logic             first;          // first beat of the block
    logic             last;           // last beat of the block
    logic             linked;         // block continues the chain of the previous block
    logic             chain_start;
    logic             uncorrectable;
    mode_t            mode;
    logic [MFI_W-1:0] mfi;
    logic [ROW_W-1:0] row;            // first row of the beat
  } rx_beat_t;

  // CONFIGURATION
  localparam int PASSES_W = 4;
  localparam int WINDOW_W = 4;
  localparam int TOL_W = 4;
  localparam int NUM_M = 5;

  typedef struct packed {
    logic [31:0] oh_user;
    logic        prbs_en;
    mode_t       mode;
  } tx_cfg_t;

  typedef struct packed {
    logic [NUM_M-1:0][PASSES_W-1:0] passes;         // index is m_sel
    logic [TOL_W-1:0]               tol;
    logic                           prbs_check_en;
    logic [WINDOW_W-1:0]            window;
  } rx_cfg_t;

  // RECEIVE LATENCY
  localparam int LATENCY_W = 16;

  // COUNTERS
  localparam int CNT_W = 64;
  localparam int CNT_ADD_W = 16;
  localparam int CNT_NUM = 16;

  typedef enum int unsigned {
    CNT_CORR_ONES   = 0,
    CNT_CORR_ZEROS  = 1,
    CNT_UNCORR      = 2,
    CNT_LOF         = 3,
    CNT_LOF_FRAMES  = 4,
    CNT_LOM         = 5,
    CNT_HDR_ERR     = 6,
    CNT_PRBS_ERR    = 7,
    CNT_BIP_ERR     = 8,
    CNT_TX_UNDERRUN = 9,
    CNT_SD_OVERRUN  = 10,
    CNT_TX_FRAMES   = 11,
    CNT_RX_FRAMES   = 12,
    CNT_DECODE_DROP = 13,
    CNT_TX_WORDS    = 14,
    CNT_RX_WORDS    = 15
  } cnt_index_e;

  // INTERRUPT STATUS BITS
  localparam int IRQ_NUM = 14;

  typedef enum int unsigned {
    IRQ_TX_CFG_APPLIED  = 0,
    IRQ_TX_CFG_REJECTED = 1,
    IRQ_RX_CFG_APPLIED  = 2,
    IRQ_RX_CFG_REJECTED = 3,
    IRQ_SYNC            = 4,
    IRQ_LOF             = 5,
    IRQ_LOM             = 6,
    IRQ_HDR_ERROR       = 7,
    IRQ_UNCORRECTABLE   = 8,
    IRQ_TX_UNDERRUN     = 9,
    IRQ_SD_OVERRUN      = 10,
    IRQ_PRBS_ERROR      = 11,
    IRQ_RX_MODE_CHANGE  = 12,
    IRQ_PRBS_LOSS       = 13
  } irq_index_e;

  // BUILD IDENTIFICATION
  localparam int ID_BUILD_W = 8;
  localparam int ID_ENGINES_W = 8;
  localparam int ID_VERSION_W = 8;
  localparam logic [ID_VERSION_W-1:0] VERSION_MAJOR = 8'd1;
  localparam logic [ID_VERSION_W-1:0] VERSION_MINOR = 8'd0;

  typedef enum logic [ID_BUILD_W-1:0] {
    ID_BUILD_HD = 8'd0,
    ID_BUILD_SD = 8'd1
  } id_build_e;

  typedef struct packed {
    logic [ID_VERSION_W-1:0] major;
    logic [ID_VERSION_W-1:0] minor;
    logic [ID_ENGINES_W-1:0] engines;
    id_build_e               build;
  } build_id_t;

  // RECEIVE ALIGNER STATES
  typedef enum logic [1:0] {
    ALIGN_HUNT    = 2'd0,
    ALIGN_PRESYNC = 2'd1,
    ALIGN_SYNC    = 2'd2
  } align_state_e;

  // MODE TABLE
  function automatic int unsigned mode_m(m_sel_e m_sel);
    return M_MIN + 64 * int'(m_sel);
  endfunction

  function automatic int unsigned mode_t_value(t_sel_e t_sel);
    return T_MIN + int'(t_sel);
  endfunction

  function automatic int unsigned mode_parity(t_sel_e t_sel);
    return GF_M * mode_t_value(t_sel) + 1;
  endfunction

  function automatic int unsigned mode_rows_per_beat(m_sel_e m_sel);
    case (m_sel)
      M_256:   return 8;
      M_320:   return 5;
      default: return 4;
    endcase
  endfunction

  function automatic int unsigned mode_beat_bits(m_sel_e m_sel);
    return mode_rows_per_beat(m_sel) * mode_m(m_sel);
  endfunction

  function automatic int unsigned mode_info_per_row(mode_t mode);
    if (mode.code == CODE_SD) return SD_K;
    return mode_m(mode.m_sel) - mode_parity(mode.t_sel);
  endfunction

  function automatic int unsigned mode_slots(mode_t mode);
    if (mode.code == CODE_SD) return SD_SLOTS;
    case ({
      mode.m_sel, mode.t_sel
    })
      {M_256, T_2} : return 58;
      {M_256, T_3} : return 56;
      {M_256, T_4} : return 53;
      {M_320, T_2} : return 93;
      {M_320, T_3} : return 90;
      {M_320, T_4} : return 86;
      {M_384, T_2} : return 135;
      {M_384, T_3} : return 132;
      {M_384, T_4} : return 128;
      {M_448, T_2} : return 186;
      {M_448, T_3} : return 182;
      {M_448, T_4} : return 177;
      {M_512, T_2} : return 245;
      {M_512, T_3} : return 240;
      default:       return 235;
    endcase
  endfunction

  // floor(T) - 2, T = (128 + m^2) / 1280, so t is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned mode_count_max(mode_t mode);
    if (mode.code == CODE_SD) return SD_SLOTS;
    case (mode.m_sel)
      M_256:   return 49;
      M_320:   return 78;
      M_384:   return 113;
      M_448:   return 154;
      default: return 202;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic mode_valid(mode_t mode);
    if (mode.code == CODE_SD) return mode.m_sel == M_256 && mode.t_sel == T_2;
    return mode.m_sel <= M_512 && mode.t_sel <= T_4;
  endfunction

endpackage
