// Unit testbench of the HD component decoder engine against a Berlekamp-Massey reference.
module tb_msn_hd_engine;
  import msn_pkg::*;

  localparam int TAG_W = msn_hd_sched_pkg::PAIR_ID_W;
  localparam int LATENCY = 10;
  localparam int POS_W = ROW_W + 1;
  localparam int FIELD = 1 << GF_M;
  localparam int ORDER = FIELD - 1;
  localparam int MAX_CYCLES = 4_000_000;
  localparam int NUM_M = 5;
  localparam int NUM_T = 3;

  // REFERENCE FIELD
  // Built from the polynomial by repeated multiplication by alpha, shared with nothing in rtl/.
  int exp_table[2*ORDER];
  int log_table[  FIELD];

  function automatic int fmul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic int finv(int a);
    return exp_table[(ORDER-log_table[a])%ORDER];
  endfunction

  function automatic int fpow_alpha(longint k);
    return exp_table[int'(k%longint'(ORDER))];
  endfunction

  // Located element alpha^(2m-2-pos), none for the extended parity bit or an unused entry.
  function automatic int element_of(int m, bit valid, int pos);
    if (!valid || pos > 2 * m - 2) return 0;
    return fpow_alpha(longint'(2 * m - 2) - longint'(pos));
  endfunction

  // COMPONENT MODEL
  typedef int pos_list_t[$];

  typedef struct {
    int syndrome[4];  // S1, S3, S5, S7
    int parity;
  } synd_t;

  function automatic synd_t syndrome_of(pos_list_t errors, int m);
    synd_t  result;
    int     power_k  [4];
    longint exponent;
    power_k = '{1, 3, 5, 7};
    result.syndrome = '{0, 0, 0, 0};
    result.parity = 0;
    foreach (errors[i]) begin
      result.parity ^= 1;
      exponent = longint'(2 * m - 2) - longint'(errors[i]);
      if (exponent >= 0) begin
        for (int k = 0; k < 4; k++) begin
          result.syndrome[k] ^= fpow_alpha(longint'(power_k[k]) * exponent);
        end
      end
    end
    return result;
  endfunction

  // Berlekamp-Massey and a search over all 1023 field elements, then the extended code rules.
  function automatic bit reference_decode(synd_t synd, int m, int t, bit zero_column,
                                          output pos_list_t positions);
    int s[9];
    int c[9];
    int b[9];
    int tmp[9];
    int len;
    int shift;
    int b_lead;
    int d;
    int coef;
    int roots;
    int value;
    int x;
    int xp;
    int parity_flip;
    positions = {};
    s[1] = synd.syndrome[0];
    s[3] = synd.syndrome[1];
    s[5] = synd.syndrome[2];
    s[7] = synd.syndrome[3];
    for (int k = 2; k <= 8; k += 2) s[k] = fmul(s[k/2], s[k/2]);
    c = '{default: 0};
    b = '{default: 0};
    c[0] = 1;
    b[0] = 1;
    len = 0;
    shift = 1;
    b_lead = 1;
    for (int n = 0; n < 2 * t; n++) begin
      d = s[n+1];
      for (int i = 1; i <= len; i++) d ^= fmul(c[i], s[n+1-i]);
      if (d == 0) begin
        shift++;
      end else begin
        tmp  = c;
        coef = fmul(d, finv(b_lead));
        for (int i = 0; i + shift <= 8; i++) c[i+shift] ^= fmul(coef, b[i]);
        if (2 * len <= n) begin
          len = n + 1 - len;
          b = tmp;
          b_lead = d;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    if (len > t) return 1'b0;
    roots = 0;
    for (int e = 0; e < ORDER; e++) begin
      x = exp_table[(ORDER-e)%ORDER];
      value = 0;
      xp = 1;
      for (int i = 0; i <= len; i++) begin
        value ^= fmul(c[i], xp);
        xp = fmul(xp, x);
      end
      if (value == 0) begin
        roots++;
        if (e > 2 * m - 2 || (zero_column && e >= m - 1)) return 1'b0;
        positions.push_back(2 * m - 2 - e);
      end
    end
    if (roots != len) return 1'b0;
    parity_flip = synd.parity ^ (len % 2);
    if (len + parity_flip > t) return 1'b0;
    if (parity_flip != 0) positions.push_back(2 * m - 1);
    positions.sort();
    return 1'b1;
  endfunction

  // DUT
  logic clk;
  logic rst_n;
  logic in_valid;
  logic [SYND_W-1:0] in_synd;
  m_sel_e in_m_sel;
  t_sel_e in_t_sel;
  logic in_zero_column;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic out_ok;
  logic [$clog2(T_MAX+1)-1:0] out_count;
  logic [T_MAX-1:0][POS_W-1:0] out_pos;
  logic [T_MAX-1:0] out_pos_valid;
  logic [T_MAX-1:0][GF_M-1:0] out_element;
  logic [TAG_W-1:0] out_tag;

  msn_hd_engine dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_synd       (in_synd),
      .i_m_sel      (in_m_sel),
      .i_t_sel      (in_t_sel),
      .i_zero_column(in_zero_column),
      .i_tag        (in_tag),
      .o_valid      (out_valid),
      .o_ok         (out_ok),
      .o_count      (out_count),
      .o_pos        (out_pos),
      .o_pos_valid  (out_pos_valid),
      .o_element    (out_element),
      .o_tag        (out_tag)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // STIMULUS RECORDS
  typedef enum int {
    KIND_CORRECTABLE,
    KIND_BEYOND,
    KIND_RANDOM_SYND,
    KIND_FIELD_SET
  } kind_e;

  typedef struct {
    int        tag;
    longint    issue_cycle;
    int        m;
    int        t;
    bit        zero_column;
    kind_e     kind;
    pos_list_t errors;
    synd_t     synd;
    bit        ref_ok;
    pos_list_t ref_pos;
  } vector_t;

  vector_t pending[$];
  longint cycle;
  int checked;
  int stats_ok[4];
  int stats_fail[4];
  int stats_miscorrect;
  int stats_count[T_MAX+1];

  // STIMULUS
  function automatic pos_list_t random_errors(int m, int weight);
    pos_list_t errors;
    int candidate;
    bit taken;
    errors = {};
    while (errors.size() < weight) begin
      candidate = $urandom_range(2 * m - 1);
      taken = 1'b0;
      foreach (errors[i]) begin
        if (errors[i] == candidate) taken = 1'b1;
      end
      if (!taken) errors.push_back(candidate);
    end
    return errors;
  endfunction

  // Extreme positions, the bits next to the boundaries and the parity bit
  function automatic pos_list_t edge_errors(int m, int weight);
    pos_list_t errors;
    int edges[5];
    int candidate;
    bit taken;
    edges  = '{0, m - 1, m, 2 * m - 2, 2 * m - 1};
    errors = {};
    while (errors.size() < weight) begin
      candidate = ($urandom_range(3) != 0) ? edges[$urandom_range(4)] : $urandom_range(2 * m - 1);
      taken = 1'b0;
      foreach (errors[i]) begin
        if (errors[i] == candidate) taken = 1'b1;
      end
      if (!taken) errors.push_back(candidate);
    end
    return errors;
  endfunction

  // Root sets with special structure: four roots summing to zero, a coset of a
  // GF(4) line, three roots s + r w^j, all at m = 512 where every exponent is in range.
  function automatic pos_list_t structured_errors(int m, int shape);
    pos_list_t errors;
    int roots[$];
    int r;
    int v1;
    int v2;
    int omega;
    bit taken;
    omega = exp_table[ORDER/3];
    r = $urandom_range(ORDER);
    v1 = $urandom_range(ORDER - 1) + 1;
    v2 = $urandom_range(ORDER - 1) + 1;
    case (shape)
      0: roots = {r, r ^ v1, r ^ v2, r ^ v1 ^ v2};
      1: roots = {r, r ^ v1, r ^ fmul(v1, omega), r ^ fmul(v1, fmul(omega, omega))};
      default: roots = {r ^ v1, r ^ fmul(v1, omega), r ^ fmul(v1, fmul(omega, omega))};
    endcase
    errors = {};
    foreach (roots[i]) begin
      if (roots[i] == 0) continue;
      taken = 1'b0;
      foreach (errors[j]) begin
        if (errors[j] == 2 * m - 2 - log_table[roots[i]]) taken = 1'b1;
      end
      if (!taken) errors.push_back(2 * m - 2 - log_table[roots[i]]);
    end
    if ($urandom_range(1) != 0) errors.push_back(2 * m - 1);
    return errors;
  endfunction

  function automatic vector_t make_vector(int tag);
    vector_t vec;
    int mode_pick;
    int weight;
    int draw;
    vec.tag = tag;
    mode_pick = $urandom_range(NUM_M * NUM_T - 1);
    vec.m = M_MIN + 64 * (mode_pick % NUM_M);
    vec.t = T_MIN + mode_pick / NUM_M;
    vec.zero_column = $urandom_range(4) == 0;
    draw = $urandom_range(99);
    if (draw < 45) begin
      vec.kind = KIND_CORRECTABLE;
      weight = $urandom_range(vec.t);
      vec.errors = ($urandom_range(3) == 0) ? edge_errors(vec.m, weight) :
          random_errors(vec.m, weight);
    end else if (draw < 75) begin
      vec.kind = KIND_BEYOND;
      weight = vec.t + 1 + $urandom_range(1);
      vec.errors = ($urandom_range(3) == 0) ? edge_errors(vec.m, weight) :
          random_errors(vec.m, weight);
    end else if (draw < 85) begin
      vec.kind   = KIND_RANDOM_SYND;
      vec.errors = {};
    end else begin
      vec.kind = KIND_FIELD_SET;
      vec.m = M_MAX;
      vec.t = ($urandom_range(1) != 0) ? 4 : 3;
      vec.errors = structured_errors(vec.m, $urandom_range(2));
    end
    // Random syndromes, with many zeros, or a few errors with one higher syndrome
    // replaced, to reach the degenerate determinant cases.
    if (vec.kind == KIND_RANDOM_SYND) begin
      if ($urandom_range(1) != 0) begin
        for (int k = 0; k < 4; k++) begin
          vec.synd.syndrome[k] = ($urandom_range(3) == 0) ? 0 : $urandom_range(ORDER);
        end
        vec.synd.parity = $urandom_range(1);
      end else begin
        vec.synd = syndrome_of(random_errors(vec.m, $urandom_range(2)), vec.m);
        vec.synd.syndrome[1+$urandom_range(2)] = ($urandom_range(3) == 0) ? 0 :
            $urandom_range(ORDER);
      end
    end else begin
      vec.synd = syndrome_of(vec.errors, vec.m);
    end
    vec.ref_ok = reference_decode(vec.synd, vec.m, vec.t, vec.zero_column, vec.ref_pos);
    return vec;
  endfunction

  function automatic vector_t directed_vector(int tag, int m, int t, bit zero_column,
                                              pos_list_t errors);
    vector_t vec;
    vec.tag = tag;
    vec.m = m;
    vec.t = t;
    vec.zero_column = zero_column;
    vec.errors = errors;
    vec.kind = errors.size() <= t ? KIND_CORRECTABLE : KIND_BEYOND;
    vec.synd = syndrome_of(vec.errors, vec.m);
    vec.ref_ok = reference_decode(vec.synd, vec.m, vec.t, vec.zero_column, vec.ref_pos);
    return vec;
  endfunction

  task automatic drive(vector_t vec);
    in_valid <= 1'b1;
    for (int k = 0; k < 4; k++) in_synd[k*GF_M+:GF_M] <= GF_M'(vec.synd.syndrome[k]);
    in_synd[SYND_W-1] <= vec.synd.parity[0];
    in_m_sel <= m_sel_e'((vec.m - M_MIN) / 64);
    in_t_sel <= t_sel_e'(vec.t - T_MIN);
    in_zero_column <= vec.zero_column;
    in_tag <= TAG_W'(vec.tag);
    vec.issue_cycle = cycle + 1;
    pending.push_back(vec);
    @(posedge clk);
  endtask

  task automatic idle();
    in_valid <= 1'b0;
    in_synd  <= SYND_W'($urandom());
    in_tag   <= TAG_W'($urandom());
    @(posedge clk);
  endtask

  function automatic pos_list_t list1(int a);
    pos_list_t result;
    result = {};
    result.push_back(a);
    return result;
  endfunction

  function automatic pos_list_t list2(int a, int b);
    pos_list_t result;
    result = list1(a);
    result.push_back(b);
    return result;
  endfunction

  // CHECKS
  function automatic bit same_list(pos_list_t a, pos_list_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) begin
      if (a[i] != b[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit in_column(int m, int s);
    return s <= m - 1;
  endfunction

  // The decoded word must be a codeword of the extended code at distance count.
  function automatic string codeword_problem(vector_t vec, pos_list_t flips);
    pos_list_t residual;
    synd_t synd;
    bit found;
    synd_t from_flips;
    residual = {};
    foreach (flips[i]) begin
      if (flips[i] < 0 || flips[i] > 2 * vec.m - 1) return "flip outside the component";
      if (vec.zero_column && in_column(vec.m, flips[i])) return "flip in the zero column half";
    end
    if (vec.kind == KIND_RANDOM_SYND) begin
      from_flips = syndrome_of(flips, vec.m);
      for (int k = 0; k < vec.t; k++) begin
        if (from_flips.syndrome[k] != vec.synd.syndrome[k]) return "flips miss a syndrome";
      end
      if (from_flips.parity != vec.synd.parity) return "flips miss the parity";
      return "";
    end
    residual = vec.errors;
    foreach (flips[i]) begin
      found = 1'b0;
      for (int j = 0; j < residual.size() && !found; j++) begin
        if (residual[j] == flips[i]) begin
          residual.delete(j);
          found = 1'b1;
        end
      end
      if (!found) residual.push_back(flips[i]);
    end
    synd = syndrome_of(residual, vec.m);
    for (int k = 0; k < vec.t; k++) begin
      if (synd.syndrome[k] != 0) return "corrected word has a nonzero syndrome";
    end
    if (synd.parity != 0) return "corrected word has odd parity";
    return "";
  endfunction

  task automatic check_output();
    vector_t vec;
    pos_list_t got;
    pos_list_t expected;
    bit must_correct;
    string problem;
    if (pending.size() == 0) $fatal(1, "output with no decode in flight, tag %0d", out_tag);
    vec = pending.pop_front();
    if (int'(out_tag) != (vec.tag & ((1 << TAG_W) - 1))) begin
      $fatal(1, "tag %0d out, %0d expected", out_tag, vec.tag);
    end
    if (cycle - vec.issue_cycle != longint'(LATENCY)) begin
      $fatal(1, "tag %0d latency %0d", vec.tag, cycle - vec.issue_cycle);
    end
    got = {};
    for (int i = 0; i < T_MAX; i++) begin
      if (out_pos_valid[i]) got.push_back(int'(out_pos[i]));
    end
    got.sort();
    if (got.size() != int'(out_count)) $fatal(1, "tag %0d count disagrees with valid", vec.tag);
    for (int i = 0; i < T_MAX; i++) begin
      if (int'(out_element[i]) != element_of(vec.m, out_pos_valid[i], int'(out_pos[i]))) begin
        $fatal(1, "tag %0d position %0d: element %h, %h expected", vec.tag, out_pos[i],
               out_element[i], element_of(vec.m, out_pos_valid[i], int'(out_pos[i])));
      end
    end

    must_correct = vec.kind == KIND_CORRECTABLE;
    if (must_correct && vec.zero_column) begin
      foreach (vec.errors[i]) begin
        if (in_column(vec.m, vec.errors[i])) must_correct = 1'b0;
      end
    end
    if (must_correct) begin
      expected = vec.errors;
      expected.sort();
      if (!vec.ref_ok || !same_list(vec.ref_pos, expected)) begin
        $fatal(1, "reference decoder misses tag %0d", vec.tag);
      end
    end

    if (out_ok != vec.ref_ok) begin
      $fatal(
          1,
          "tag %0d m %0d t %0d zc %0d kind %s errors %p synd %h %h %h %h %0d: ok %0d, %0d expected",
          vec.tag, vec.m, vec.t, vec.zero_column, vec.kind.name(), vec.errors,
          vec.synd.syndrome[0], vec.synd.syndrome[1], vec.synd.syndrome[2], vec.synd.syndrome[3],
          vec.synd.parity, out_ok, vec.ref_ok);
    end
    if (out_ok) begin
      if (!same_list(got, vec.ref_pos)) begin
        $fatal(1, "tag %0d m %0d t %0d errors %p: positions %p, %p expected", vec.tag, vec.m,
               vec.t, vec.errors, got, vec.ref_pos);
      end
      problem = codeword_problem(vec, got);
      if (problem != "") $fatal(1, "tag %0d: %s", vec.tag, problem);
      if (int'(out_count) > vec.t) $fatal(1, "tag %0d count above t", vec.tag);
      if (vec.kind != KIND_CORRECTABLE && vec.kind != KIND_FIELD_SET
          && vec.kind != KIND_RANDOM_SYND) begin
        stats_miscorrect++;
      end
      stats_ok[int'(vec.kind)]++;
      stats_count[out_count]++;
    end else begin
      if (out_count != 0 || out_pos_valid != '0) $fatal(1, "tag %0d failed with flips", vec.tag);
      stats_fail[int'(vec.kind)]++;
    end
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) check_output();
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // MAIN
  int seed;
  int num_vectors;
  int tag;
  int gap_rate;
  int mode_m_value;
  int mode_t_value;
  pos_list_t empty;

  initial begin
    int value;
    cycle = 0;
    checked = 0;
    empty = {};
    stats_ok = '{default: 0};
    stats_fail = '{default: 0};
    stats_count = '{default: 0};
    stats_miscorrect = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%d", num_vectors)) num_vectors = 30000;
    void'($urandom(seed));

    value = 1;
    for (int i = 0; i < ORDER; i++) begin
      exp_table[i] = value;
      exp_table[i+ORDER] = value;
      log_table[value] = i;
      value <<= 1;
      if ((value & FIELD) != 0) value ^= int'(GF_POLY);
    end
    log_table[0] = 0;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_synd = '0;
    in_m_sel = M_256;
    in_t_sel = T_2;
    in_zero_column = 1'b0;
    in_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // DIRECTED: zero syndrome, parity only, every edge alone and in pairs, both halves
    tag = 0;
    for (int mi = 0; mi < NUM_M; mi++) begin
      for (int ti = 0; ti < NUM_T; ti++) begin
        mode_m_value = M_MIN + 64 * mi;
        mode_t_value = T_MIN + ti;
        for (int zc = 0; zc < 2; zc++) begin
          int edges[5];
          edges = '{0, mode_m_value - 1, mode_m_value, 2 * mode_m_value - 2, 2 * mode_m_value - 1};
          drive(directed_vector(tag++, mode_m_value, mode_t_value, zc[0], empty));
          for (int i = 0; i < 5; i++) begin
            drive(directed_vector(tag++, mode_m_value, mode_t_value, zc[0], list1(edges[i])));
            for (int j = i + 1; j < 5; j++) begin
              drive(directed_vector(
                    tag++, mode_m_value, mode_t_value, zc[0], list2(edges[i], edges[j])));
            end
          end
          for (int w = 3; w <= mode_t_value + 2; w++) begin
            drive(directed_vector(
                  tag++, mode_m_value, mode_t_value, zc[0], edge_errors(mode_m_value, w)));
          end
        end
      end
    end

    // RANDOM: long back-to-back bursts with a few idle gaps
    gap_rate = 0;
    for (int n = 0; n < num_vectors; n++) begin
      if (n % 2000 == 0) gap_rate = $urandom_range(3) == 0 ? 8 : 0;
      if (gap_rate != 0 && $urandom_range(gap_rate) == 0) idle();
      drive(make_vector(tag++));
    end

    // ONE-CYCLE RESET IN A BACK-TO-BACK STREAM
    // The decodes in flight and the one offered in the reset cycle are lost, and the next one is
    // offered in the first cycle after the reset.
    for (int n = 0; n < 2 * LATENCY; n++) drive(make_vector(tag++));
    rst_n <= 1'b0;
    drive(make_vector(tag++));
    pending.delete();
    rst_n <= 1'b1;
    for (int n = 0; n < 200; n++) drive(make_vector(tag++));
    in_valid <= 1'b0;

    repeat (LATENCY + 4) @(posedge clk);
    if (pending.size() != 0) $fatal(1, "%0d decodes never came out", pending.size());
    $display("vectors %0d, miscorrections %0d, successes by flip count %p", checked,
             stats_miscorrect, stats_count);
    $display("correctable ok %0d fail %0d, beyond t ok %0d fail %0d", stats_ok[KIND_CORRECTABLE],
             stats_fail[KIND_CORRECTABLE], stats_ok[KIND_BEYOND], stats_fail[KIND_BEYOND]);
    $display("random syndromes ok %0d fail %0d, structured roots ok %0d fail %0d",
             stats_ok[KIND_RANDOM_SYND], stats_fail[KIND_RANDOM_SYND], stats_ok[KIND_FIELD_SET],
             stats_fail[KIND_FIELD_SET]);
    if (stats_ok[KIND_BEYOND] + stats_fail[KIND_BEYOND] == 0) $fatal(1, "no beyond-t vectors");
    if (stats_ok[KIND_FIELD_SET] == 0) $fatal(1, "no structured vector decoded");
    $display("TEST PASSED");
    $finish;
  end

endmodule
