// Testbench types, register map and line helpers for the HD top-level testbench.
package msn_tb_pkg;
  import msn_pkg::*;

  // CLOCK AND CLIENT RATE
  localparam real CLOCK_HZ = 450.0e6;
  localparam int RATE_STEP = 125;  // 400e9 / (1024 * 450e6) = 125/144 word per cycle
  localparam int RATE_WORD = 144;
  localparam longint LINE_BITS = longint'(HD_LINE_W);  // for 64-bit stream positions

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_BUILD_ID = 12'h018;
  localparam logic [11:0] REG_TX_CFG = 12'h020;
  localparam logic [11:0] REG_TX_OH_USER = 12'h024;
  localparam logic [11:0] REG_TX_COMMIT = 12'h028;
  localparam logic [11:0] REG_TX_ACTIVE = 12'h02C;
  localparam logic [11:0] REG_RX_CFG = 12'h030;
  localparam logic [11:0] REG_RX_PASSES = 12'h034;
  localparam logic [11:0] REG_RX_COMMIT = 12'h038;
  localparam logic [11:0] REG_RX_ACTIVE = 12'h03C;
  localparam logic [11:0] REG_RX_PASSES_ACTIVE = 12'h040;
  localparam logic [11:0] REG_RX_OH_USER = 12'h044;
  localparam logic [11:0] REG_RX_OH_STATUS = 12'h048;
  localparam logic [11:0] REG_LATENCY = 12'h050;
  localparam logic [11:0] REG_CNT_SNAPSHOT = 12'h060;
  localparam logic [11:0] REG_CNT_BASE = 12'h100;

  localparam logic [31:0] ID_HD = 32'h4D53_0001;
  localparam logic [31:0] BUILD_ID_HD = 32'h0100_4000;
  localparam logic [31:0] BUILD_ID_SD = 32'h0100_1001;
  localparam logic [31:0] TX_CFG_RESET = 32'h0000_0008;
  localparam logic [31:0] RX_CFG_RESET = 32'h0000_6007;
  localparam logic [31:0] RX_PASSES_RESET = 32'h0004_3322;

  // writable bits of each read-write register
  localparam logic [31:0] CTRL_MASK = 32'h0000_0003;
  localparam logic [31:0] IRQ_MASK = 32'h0000_3FFF;
  localparam logic [31:0] TX_CFG_MASK = 32'h0000_013F;
  localparam logic [31:0] RX_CFG_MASK = 32'h0000_F10F;
  localparam logic [31:0] RX_PASSES_MASK = 32'h000F_FFFF;
  localparam int RX_CFG_PRBS_CHK = 8;

  // STATUS FIELDS
  localparam int STATUS_RX_STATE_LSB = 0;
  localparam int STATUS_RX_ROTATION_LSB = 2;
  localparam int STATUS_TX_COMMIT_PENDING = 4;
  localparam int STATUS_RX_COMMIT_PENDING = 5;
  localparam int STATUS_TX_DRAIN = 6;
  localparam int STATUS_RX_CFG_WAIT = 7;
  localparam int STATUS_RX_MODE_LSB = 8;
  localparam int STATUS_RX_MODE_VALID = 14;
  localparam int STATUS_PRBS_LOCK = 15;
  localparam int STATUS_TX_MODE_LSB = 16;
  localparam logic [31:0] STATUS_RX_MODE_MASK = 32'h0000_3F00;

  // STIMULUS SETTINGS
  typedef enum int {
    SOURCE_SATURATE,
    SOURCE_RATE,
    SOURCE_RANDOM
  } source_mode_e;

  typedef enum int {
    READY_ALWAYS,
    READY_HOLD,
    READY_STALL,
    READY_RANDOM
  } ready_mode_e;

  typedef enum int {
    RX_IDLE,
    RX_FILE,
    RX_LOOPBACK
  } rx_source_e;

  typedef enum int {
    SINK_NONE,
    SINK_LOOPBACK,
    SINK_FILE
  } sink_check_e;

  // OBSERVED FRAME
  localparam int INFO_SEEN_W = 80;  // overhead bits up to the user field
  localparam int FRAME_HEAD_W = HDR_W + INFO_SEEN_W;

  typedef struct {
    int                 segment;
    int                 index;          // frame number inside its segment
    longint             start_bit;      // position in the segment's line stream
    longint             cycle;          // cycle in which the frame's header was complete
    longint             start_edge;     // edge at which the word holding bit 0 moved
    logic [MFI_W-1:0]   mfi;
    mode_t              mode;
    logic               chain_start;
    logic [DRAIN_W-1:0] drain;
    mode_t              next_mode;
    int                 count;
    logic               prbs;
    logic [5:0]         echo_mode;
    logic [31:0]        user;
    logic               remote_defect;
  } frame_info_t;

  // TRANSMIT STATUS SAMPLE
  // CNT_TX_FRAMES read twice around a STATUS read, kept only when both snapshots agree
  typedef struct {
    longint          snapshot_edge;
    longint          status_edge;
    longint unsigned frames;
    logic [5:0]      mode;
  } tx_sample_t;

  // MODE HELPERS
  function automatic mode_t hd_mode(int index);
    mode_t mode;
    mode.code  = CODE_HD;
    mode.m_sel = m_sel_e'(index % 5);
    mode.t_sel = t_sel_e'(index / 5);
    return mode;
  endfunction

  function automatic int mode_index(mode_t mode);
    logic [5:0] bits;
    bits = mode;
    return int'(bits);
  endfunction

  function automatic longint frame_bits(mode_t mode);
    longint m;
    m = longint'(mode_m(mode.m_sel));
    return longint'(HDR_W) + m * m;
  endfunction

  function automatic real frame_cycles(mode_t mode);
    return real'(frame_bits(mode)) / real'(HD_LINE_W);
  endfunction

  function automatic string mode_name(mode_t mode);
    return $sformatf("m%0d_t%0d", mode_m(mode.m_sel), mode_t_value(mode.t_sel));
  endfunction

  function automatic int count_limit(mode_t mode);
    int slots;
    int count_max;
    slots = int'(mode_slots(mode));
    count_max = int'(mode_count_max(mode));
    return (slots < count_max) ? slots : count_max;
  endfunction

  // HEADER CODE
  // Header bit 64 + s is the coefficient of x^(62-s), so F[0] enters the divider first.
  function automatic logic [HDR_BCH_PAR_W-1:0] header_parity(logic [HDR_FIELD_W-1:0] fields);
    logic [HDR_BCH_PAR_W-1:0] remainder;
    logic feedback;
    remainder = '0;
    for (int s = 0; s < HDR_FIELD_W; s++) begin
      feedback  = fields[s] ^ remainder[HDR_BCH_PAR_W-1];
      remainder = {remainder[HDR_BCH_PAR_W-2:0], 1'b0};
      if (feedback) remainder ^= HDR_GEN_POLY[HDR_BCH_PAR_W-1:0];
    end
    return remainder;
  endfunction

  // header bits 109 to 126, highest degree first
  function automatic logic [HDR_BCH_PAR_W-1:0] header_parity_bits(logic [HDR_FIELD_W-1:0] fields);
    logic [HDR_BCH_PAR_W-1:0] remainder;
    logic [HDR_BCH_PAR_W-1:0] bits;
    remainder = header_parity(fields);
    for (int i = 0; i < HDR_BCH_PAR_W; i++) bits[i] = remainder[HDR_BCH_PAR_W-1-i];
    return bits;
  endfunction

  // SCRAMBLER
  function automatic logic [INFO_SEEN_W-1:0] scrambler_prefix();
    logic [INFO_SEEN_W-1:0] z;
    for (int n = 0; n < INFO_SEEN_W; n++) begin
      z[n] = (n < SCR_LEN) ? 1'b1 : z[n-SCR_LEN] ^ z[n-SCR_TAP];
    end
    return z;
  endfunction

  // CARRIER ROTATION
  // One quarter turn maps symbol (I, Q) on bits 2k and 2k+1 to (NOT Q, I).
  function automatic logic [HD_LINE_W-1:0] rotate_word(logic [HD_LINE_W-1:0] word,
                                                       int quarter_turns);
    logic [HD_LINE_W-1:0] rotated;
    logic in_phase;
    logic quadrature;
    for (int k = 0; k < HD_LINE_W / 2; k++) begin
      in_phase   = word[2*k];
      quadrature = word[2*k+1];
      case (quarter_turns & 3)
        1: {rotated[2*k+1], rotated[2*k]} = {in_phase, ~quadrature};
        2: {rotated[2*k+1], rotated[2*k]} = {~quadrature, ~in_phase};
        3: {rotated[2*k+1], rotated[2*k]} = {~in_phase, quadrature};
        default: {rotated[2*k+1], rotated[2*k]} = {quadrature, in_phase};
      endcase
    end
    return rotated;
  endfunction

  // TEXT FILES
  function automatic string trim_line(string text);
    string trimmed;
    trimmed = text;
    while (trimmed.len() > 0 && (trimmed[trimmed.len()-1] inside {8'h0A, 8'h0D, " "})) begin
      trimmed = trimmed.substr(0, trimmed.len() - 2);
    end
    return trimmed;
  endfunction

  // RANDOM HELPERS
  function automatic logic [HD_LINE_W-1:0] random_line_word();
    logic [HD_LINE_W-1:0] word;
    for (int i = 0; i < HD_LINE_W / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // bits until the next error of a binary-symmetric channel, at least 1
  function automatic longint error_gap(real rate);
    real uniform;
    if (rate <= 0.0) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (rate >= 1.0) return 1;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    return 1 + longint'($floor($ln(uniform) / $ln(1.0 - rate)));
  endfunction

endpackage
