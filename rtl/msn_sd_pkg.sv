// Constants, types and field functions of the SD build.
package msn_sd_pkg;

  // The encoder and the engine each use part of these constants, so neither uses them all.
  // verilator lint_off UNUSEDPARAM

  import msn_pkg::*;

  // COMPONENT CODE
  localparam int SD_BCH_PAR_W = SD_N - 1 - SD_K;  // degree of the generator
  localparam int SD_PAR_W = SD_BCH_PAR_W + 1;  // BCH parity and the even parity bit
  localparam int SD_EXT = SD_BCH_PAR_W;  // index of the even parity bit
  localparam int SD_X_ORDER = (1 << SD_GF_M) - 1;  // x^255 = 1 modulo the generator

  // BEATS
  // SD beats have the length of HD beats at m = 256, so the builder and gearbox need no SD case.
  localparam int SD_ROWS = mode_rows_per_beat(MODE_RESET_SD.m_sel);
  localparam int SD_BEATS = SD_N / SD_ROWS;
  localparam int SD_SPLIT_ROW = (SD_K / SD_ROWS) * SD_ROWS;  // beat with the last information row
  localparam int SD_LAST_ROW = SD_N - SD_ROWS;

  typedef logic [SD_ROWS-1:0][SD_N-1:0] sd_rows_t;  // entry k is row k of a beat, bit c column c
  typedef logic [SD_ROWS-1:0][SD_PAR_W-1:0] sd_row_parity_t;  // {even parity, remainder}
  typedef logic [SD_BCH_PAR_W-1:0][SD_N-1:0] sd_remainder_planes_t;  // plane i is bit i of every column

  // CHASE-PYNDIAH ENGINE
  localparam int SD_CHANNEL_W = 4;  // C, odd from -7 to 7
  localparam int SD_SOFT_W = 5;  // R and W
  localparam int SD_SOFT_MAX = 15;
  localparam int SD_MAG_W = 4;
  localparam int SD_METRIC_W = 7;
  localparam int SD_POS_W = 8;
  localparam int SD_PARITY_POS = SD_N - 1;
  localparam int SD_LRP = 4;
  localparam int SD_PATTERNS = 1 << SD_LRP;
  localparam int SD_HALF_ITERATIONS = 6;
  localparam int SD_HALF_W = 3;
  localparam int SD_WEIGHT_W = 4;  // a_h in sixteenths
  localparam int SD_WEIGHT_SHIFT = 4;
  localparam int SD_BETA_W = 3;
  localparam int SD_ENG_LATENCY = 14;

  typedef logic [SD_GF_M-1:0] sd_gf_t;
  typedef logic [SD_GF_M-1:0][SD_GF_M-1:0] sd_gf_map_t;  // entry i is the image of alpha^i
  typedef logic [SD_N-1:0][SD_GF_M-1:0] sd_gf_columns_t;  // entry i belongs to position i
  typedef logic signed [SD_SOFT_W-1:0] sd_soft_t;
  typedef logic [SD_MAG_W-1:0] sd_mag_t;
  typedef logic [SD_METRIC_W-1:0] sd_metric_t;
  typedef logic [SD_POS_W-1:0] sd_pos_t;
  typedef logic [SD_HALF_W-1:0] sd_half_t;  // half-iteration 0 to 5
  typedef logic [SD_BETA_W-1:0] sd_beta_t;

  typedef logic [SD_N-1:0][SD_SAMPLE_W-1:0] sd_line_samples_t;  // {h, q} per position
  typedef sd_soft_t [SD_N-1:0] sd_line_soft_t;
  typedef sd_mag_t [SD_N-1:0] sd_line_mag_t;
  typedef logic [SD_PATTERNS-1:0][SD_N-1:0] sd_pattern_lines_t;  // one line-wide vector per pattern
  typedef sd_metric_t [SD_PATTERNS-1:0] sd_metrics_t;
  typedef logic [SD_PATTERNS-1:0][SD_PATTERNS-1:0] sd_order_t;  // [j][k]: pattern k ranks ahead of j

  typedef struct packed {
    logic [SD_MAG_W:0] mag;  // SD_MAG_EMPTY for an unused entry
    sd_pos_t           pos;
  } sd_lrp_entry_t;

  typedef sd_lrp_entry_t [SD_LRP-1:0] sd_lrp_list_t;  // least reliable first

  localparam logic [SD_MAG_W:0] SD_MAG_EMPTY = 1 << SD_MAG_W;

  typedef struct packed {
    logic ok;
    logic has_first;
    logic has_second;
    logic parity_flip;
    sd_gf_t first;  // locators of the corrected positions
    sd_gf_t second;
  } sd_decode_t;

  typedef sd_decode_t [SD_PATTERNS-1:0] sd_decodes_t;

  // HALF-ITERATION CONSTANTS
  function automatic logic [SD_WEIGHT_W-1:0] sd_weight(sd_half_t half);
    case (half)
      3'd0: return 4'd0;
      3'd1: return 4'd4;
      3'd2: return 4'd6;
      3'd3: return 4'd8;
      3'd4: return 4'd10;
      default: return 4'd12;
    endcase
  endfunction

  function automatic sd_beta_t sd_beta(sd_half_t half);
    return SD_BETA_W'(half) + SD_BETA_W'(2);
  endfunction

  // GF(2^8)
  localparam int SD_PRODUCT_W = 2 * SD_GF_M - 1;

  function automatic sd_gf_t sd_gf_mul(sd_gf_t a, sd_gf_t b);
    logic [SD_PRODUCT_W-1:0] product;
    product = '0;
    for (int i = 0; i < SD_GF_M; i++) begin
      product ^= SD_PRODUCT_W'({SD_GF_M{a[i]}} & b) << i;
    end
    for (int k = SD_PRODUCT_W - 1; k >= SD_GF_M; k--) begin
      if (product[k]) product ^= SD_PRODUCT_W'(SD_GF_POLY) << (k - SD_GF_M);
    end
    return product[SD_GF_M-1:0];
  endfunction

  function automatic sd_gf_t sd_gf_map(sd_gf_map_t map, sd_gf_t x);
    sd_gf_t result;
    result = '0;
    for (int i = 0; i < SD_GF_M; i++) begin
      if (x[i]) result ^= map[i];
    end
    return result;
  endfunction

  // x^(2^k) as a linear map
  function automatic sd_gf_map_t sd_frob_map(int k);
    sd_gf_map_t map;
    sd_gf_t value;
    for (int i = 0; i < SD_GF_M; i++) begin
      value = SD_GF_M'(1) << i;
      for (int s = 0; s < k; s++) value = sd_gf_mul(value, value);
      map[i] = value;
    end
    return map;
  endfunction

  function automatic sd_gf_t sd_trace_mask();
    sd_gf_t mask;
    sd_gf_t power;
    sd_gf_t sum;
    for (int i = 0; i < SD_GF_M; i++) begin
      power = SD_GF_M'(1) << i;
      sum   = '0;
      for (int k = 0; k < SD_GF_M; k++) begin
        sum ^= power;
        power = sd_gf_mul(power, power);
      end
      mask[i] = sum[0];
    end
    return mask;
  endfunction

  // A linear map Q with Q(c)^2 + Q(c) = c for every c of trace 0. The images z^2 + z span the
  // trace-0 half, a unit vector completes the basis, and each unit vector is then written in
  // that basis with the preimages accumulated alongside.
  function automatic sd_gf_map_t sd_quad_map();
    sd_gf_map_t pivot_vec;
    sd_gf_map_t pivot_pre;
    sd_gf_t pivot_used;
    sd_gf_t vec;
    sd_gf_t pre;
    sd_gf_map_t map;
    pivot_vec  = '0;
    pivot_pre  = '0;
    pivot_used = '0;
    for (int n = 1; n < (1 << SD_GF_M) + SD_GF_M; n++) begin
      if (n < (1 << SD_GF_M)) begin
        pre = SD_GF_M'(n);
        vec = sd_gf_mul(pre, pre) ^ pre;
      end else begin
        pre = '0;
        vec = SD_GF_M'(1) << (n - (1 << SD_GF_M));
      end
      for (int b = SD_GF_M - 1; b >= 0; b--) begin
        if (vec[b]) begin
          if (pivot_used[b]) begin
            vec ^= pivot_vec[b];
            pre ^= pivot_pre[b];
          end else begin
            pivot_used[b] = 1'b1;
            pivot_vec[b]  = vec;
            pivot_pre[b]  = pre;
            vec           = '0;
          end
        end
      end
    end
    for (int i = 0; i < SD_GF_M; i++) begin
      vec = SD_GF_M'(1) << i;
      pre = '0;
      for (int b = SD_GF_M - 1; b >= 0; b--) begin
        if (vec[b]) begin
          vec ^= pivot_vec[b];
          pre ^= pivot_pre[b];
        end
      end
      map[i] = pre;
    end
    return map;
  endfunction

  // Column of each position in S1 (step alpha) or S3 (step alpha^3). The parity position adds
  // nothing.
  function automatic sd_gf_columns_t sd_columns(sd_gf_t step);
    sd_gf_columns_t columns;
    sd_gf_t value;
    value   = SD_GF_M'(1);
    columns = '0;
    for (int e = 0; e < SD_N - 1; e++) begin
      columns[SD_N-2-e] = value;
      value = sd_gf_mul(value, step);
    end
    return columns;
  endfunction

  localparam sd_gf_map_t SD_FROB1_MAP = sd_frob_map(1);
  localparam sd_gf_map_t SD_FROB2_MAP = sd_frob_map(2);
  localparam sd_gf_map_t SD_FROB3_MAP = sd_frob_map(3);
  localparam sd_gf_map_t SD_FROB4_MAP = sd_frob_map(4);
  localparam sd_gf_map_t SD_FROB5_MAP = sd_frob_map(5);
  localparam sd_gf_map_t SD_FROB6_MAP = sd_frob_map(6);
  localparam sd_gf_map_t SD_FROB7_MAP = sd_frob_map(7);
  localparam sd_gf_t SD_TRACE_MASK = sd_trace_mask();
  localparam sd_gf_map_t SD_QUAD_MAP = sd_quad_map();
  localparam sd_gf_columns_t SD_COLUMN1 = sd_columns(SD_GF_M'(2));
  localparam sd_gf_columns_t SD_COLUMN3 = sd_columns(SD_GF_M'(8));

  function automatic sd_gf_t sd_gf_sq(sd_gf_t x);
    return sd_gf_map(SD_FROB1_MAP, x);
  endfunction

  // x^252 = 1 / x^3 for x != 0, as a three-level product tree of conjugates
  function automatic sd_gf_t sd_gf_inv_cube(sd_gf_t x);
    sd_gf_t low;
    sd_gf_t mid;
    sd_gf_t high;
    low  = sd_gf_mul(sd_gf_map(SD_FROB2_MAP, x), sd_gf_map(SD_FROB3_MAP, x));
    mid  = sd_gf_mul(sd_gf_map(SD_FROB4_MAP, x), sd_gf_map(SD_FROB5_MAP, x));
    high = sd_gf_mul(sd_gf_map(SD_FROB6_MAP, x), sd_gf_map(SD_FROB7_MAP, x));
    return sd_gf_mul(sd_gf_mul(low, mid), high);
  endfunction

  function automatic logic sd_gf_trace(sd_gf_t x);
    return ^(x & SD_TRACE_MASK);
  endfunction

  // LEAST RELIABLE POSITIONS
  // Merge of two sorted lists by rank. Every position of the low list is below every position
  // of the high list, so the low list wins ties and only magnitudes are compared.
  function automatic sd_lrp_list_t sd_lrp_merge(sd_lrp_list_t low, sd_lrp_list_t high);
    localparam int RANK_W = $clog2(2 * SD_LRP);
    logic [SD_LRP-1:0][RANK_W-1:0] low_rank;
    logic [SD_LRP-1:0][RANK_W-1:0] high_rank;
    sd_lrp_list_t merged;
    for (int i = 0; i < SD_LRP; i++) begin
      low_rank[i]  = RANK_W'(i);
      high_rank[i] = RANK_W'(i);
      for (int k = 0; k < SD_LRP; k++) begin
        if (high[k].mag < low[i].mag) low_rank[i] += RANK_W'(1);
        if (low[k].mag <= high[i].mag) high_rank[i] += RANK_W'(1);
      end
    end
    merged = '0;
    for (int r = 0; r < SD_LRP; r++) begin
      for (int i = 0; i < SD_LRP; i++) begin
        if (low_rank[i] == RANK_W'(r)) merged[r] |= low[i];
        if (high_rank[i] == RANK_W'(r)) merged[r] |= high[i];
      end
    end
    return merged;
  endfunction

  function automatic sd_lrp_list_t sd_lrp_merge4(sd_lrp_list_t list0, sd_lrp_list_t list1,
                                                 sd_lrp_list_t list2, sd_lrp_list_t list3);
    return sd_lrp_merge(sd_lrp_merge(list0, list1), sd_lrp_merge(list2, list3));
  endfunction

  // DECODER
  // A block is stored as 16 x 16 tiles of 16 x 16 entries, tile (R, C) in bank (R + C) mod 16, so a
  // band of 16 rows or 16 columns reads one tile from every bank.
  localparam int SD_ENGINES = 16;
  localparam int SD_TILE = 16;  // tile side in entries
  localparam int SD_TILES = SD_N / SD_TILE;  // tiles along a line
  localparam int SD_BANKS = SD_TILES;
  localparam int SD_BAND_W = $clog2(SD_TILES);
  localparam int SD_BEAT_IDX_W = $clog2(SD_BEATS);
  localparam int SD_BUFFERS = 3;
  localparam int SD_BUF_W = 2;
  localparam int SD_BANK_DEPTH = SD_BUFFERS * SD_TILES;
  localparam int SD_BANK_ADDR_W = $clog2(SD_BANK_DEPTH);
  localparam int SD_HALF_TILES = SD_TILE / SD_ROWS;  // a beat fills half the rows of a tile band
  localparam int SD_BAND_BITS = SD_ENGINES * SD_N;
  localparam int SD_OUT_SLOTS = 2;
  localparam int SD_OUT_DEPTH = SD_OUT_SLOTS * SD_TILES;
  localparam int SD_OUT_ADDR_W = $clog2(SD_OUT_DEPTH);

  // Schedule phases, counted from the tick that starts a period
  localparam int SD_SLOT_CYCLES = SD_N / SD_ENGINES;
  localparam int SD_HALF_SLOTS = SD_HALF_ITERATIONS;
  localparam int SD_ISSUE_CYCLES = SD_HALF_SLOTS * SD_SLOT_CYCLES;
  localparam int SD_FINAL_PHASE = (SD_HALF_SLOTS - 2) * SD_SLOT_CYCLES;  // old block, last half-iteration
  localparam int SD_FREE_PHASE = SD_FINAL_PHASE + SD_SLOT_CYCLES;  // old block has read its buffer
  localparam int SD_READ_LATENCY = 2;  // issue register to engine input
  localparam int SD_MIN_PERIOD = SD_ISSUE_CYCLES + 1 + SD_READ_LATENCY + SD_ENG_LATENCY - 1;
  localparam int SD_PASS_PERIOD = SD_FREE_PHASE;  // after a passed block, which only copies its hard bits
  localparam int SD_TICK_DELAY = 24;  // frame start to the tick of the block before it
  localparam int SD_FIRST_BEAT_MIN = 9;  // frame start to the first beat of its block, at least
  localparam int SD_LAST_BEAT_MIN = 64;  // frame start to the last beat of its block, at least
  localparam int SD_FLYWHEEL_RESET = 127;  // flywheel period before two frame starts were seen
  localparam int SD_OUT_AGE = 416;  // frame start to the first output beat on a regular line
  localparam int SD_OUT_READY = 104;  // phase of the old period at the first output beat, at least
  localparam int SD_OUT_PIPE = 5;  // output start to the first beat
  localparam int SD_TIMER_W = 11;

  typedef logic [SD_BAND_W-1:0] sd_band_t;
  typedef logic [SD_BUF_W-1:0] sd_buf_t;
  typedef logic [SD_BEAT_IDX_W-1:0] sd_beat_idx_t;
  typedef logic [SD_TIMER_W-1:0] sd_timer_t;

  typedef logic [SD_ROWS-1:0][SD_TILES-1:0][SD_TILE-1:0][SD_SAMPLE_W-1:0] sd_soft_beat_t;
  typedef logic [SD_ROWS-1:0][SD_TILE-1:0][SD_SAMPLE_W-1:0] sd_half_tile_t;  // [row][column]
  typedef logic [SD_TILE-1:0][SD_TILE-1:0][SD_SAMPLE_W-1:0] sd_tile_samples_t;
  typedef logic [SD_TILE-1:0][SD_TILE-1:0][SD_SOFT_W-1:0] sd_tile_soft_t;
  typedef sd_line_samples_t [SD_ENGINES-1:0] sd_band_samples_t;  // entry e is line e of the band
  typedef sd_line_soft_t [SD_ENGINES-1:0] sd_band_soft_t;
  typedef logic [SD_ENGINES-1:0][SD_N-1:0] sd_band_bits_t;

  typedef struct packed {
    logic     valid;
    sd_buf_t  buffer;
    sd_band_t band;
    sd_half_t half;
    logic     decode;  // clear for a block passed on undecoded
  } sd_issue_t;

  typedef struct packed {
    rx_beat_t             beat;     // sideband of the first beat
    logic                 hdr_err;
    logic [LATENCY_W-1:0] stamp;
    logic                 overrun;
  } sd_block_info_t;

  function automatic sd_gf_t sd_gf_power(int exponent);
    sd_gf_t value;
    value = SD_GF_M'(1);
    for (int i = 0; i < exponent; i++) value = sd_gf_mul(value, SD_GF_M'(2));
    return value;
  endfunction

  function automatic sd_gf_map_t sd_scale_map(sd_gf_t factor);
    sd_gf_map_t map;
    for (int i = 0; i < SD_GF_M; i++) map[i] = sd_gf_mul(SD_GF_M'(1) << i, factor);
    return map;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
