// Unit testbench of the register block, HD and SD builds side by side on one APB bus.
module tb_msn_regs;
  import msn_pkg::*;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_ACCESSES = 3000;
  localparam int RX_CFG_TRIALS = 400;
  localparam int ENGINES_HD = 64;
  localparam int ENGINES_SD = 16;

  // REGISTER MAP
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] A_BUILD_ID = 12'h018;
  localparam logic [11:0] A_TX_CFG = 12'h020;
  localparam logic [11:0] A_TX_OH_USER = 12'h024;
  localparam logic [11:0] A_TX_COMMIT = 12'h028;
  localparam logic [11:0] A_TX_ACTIVE = 12'h02C;
  localparam logic [11:0] A_RX_CFG = 12'h030;
  localparam logic [11:0] A_RX_PASSES = 12'h034;
  localparam logic [11:0] A_RX_COMMIT = 12'h038;
  localparam logic [11:0] A_RX_ACTIVE = 12'h03C;
  localparam logic [11:0] A_RX_PASSES_ACTIVE = 12'h040;
  localparam logic [11:0] A_RX_OH_USER = 12'h044;
  localparam logic [11:0] A_RX_OH_STATUS = 12'h048;
  localparam logic [11:0] A_LATENCY = 12'h050;
  localparam logic [11:0] A_CNT_SNAPSHOT = 12'h060;
  localparam logic [11:0] A_CNT_BASE = 12'h100;

  localparam logic [31:0] ID_HD = 32'h4D53_0001;
  localparam logic [31:0] ID_SD = 32'h4D53_0002;
  localparam logic [31:0] BUILD_ID_RESET[2] = '{32'h0100_4000, 32'h0100_1001};  // HD, SD
  localparam logic [31:0] TX_CFG_RESET[2] = '{32'h0000_0008, 32'h0000_0001};  // HD, SD
  localparam logic [31:0] RX_CFG_RESET = 32'h0000_6007;
  localparam logic [31:0] RX_PASSES_RESET = 32'h0004_3322;

  // Read-write registers and their writable bits.
  localparam int RW_NUM = 6;
  localparam logic [11:0] RW_ADDR[RW_NUM] = '{
      A_CTRL,
      A_IRQ_ENABLE,
      A_TX_CFG,
      A_TX_OH_USER,
      A_RX_CFG,
      A_RX_PASSES
  };
  localparam logic [31:0] RW_MASK[RW_NUM] = '{
      32'h0000_0003,
      32'h0000_3FFF,
      32'h0000_013F,
      32'hFFFF_FFFF,
      32'h0000_F10F,
      32'h000F_FFFF
  };
  // The bus is shared, so the SD build gets the HD reset mode back in TX_CFG.
  localparam logic [31:0] RW_RESTORE[RW_NUM] = '{
      32'h0,
      32'h0,
      TX_CFG_RESET[0],
      32'h0,
      RX_CFG_RESET,
      RX_PASSES_RESET
  };

  localparam int UNMAPPED_NUM = 24;
  localparam logic [11:0] UNMAPPED[UNMAPPED_NUM] = '{
      12'h014,
      12'h01C,
      12'h04C,
      12'h054,
      12'h058,
      12'h05C,
      12'h064,
      12'h068,
      12'h070,
      12'h0FC,
      12'h180,
      12'h184,
      12'h1F8,
      12'h200,
      12'hFFC,
      12'h001,
      12'h006,
      12'h023,
      12'h102,
      12'h17F,
      12'h00D,
      12'h029,
      12'h03A,
      12'h061
  };

  // Transmit sets legal in one build only, HD first
  localparam logic [31:0] TX_SET_A[2] = '{32'h0000_0110, 32'h0000_0101};
  localparam logic [31:0] TX_SET_B[2] = '{32'h0000_0026, 32'h0000_0001};

  logic clk;
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata[2];
  logic pready[2];
  logic pslverr[2];

  // DATAPATH SIDE
  logic tx_srst[2];
  logic rx_srst[2];
  tx_cfg_t tx_active[2];
  tx_cfg_t tx_shadow[2];
  logic tx_pending[2];
  logic tx_apply;
  rx_cfg_t rx_active[2];
  rx_cfg_t rx_shadow[2];
  logic rx_pending[2];
  logic rx_apply;
  rx_cfg_t rx_request[2];
  logic rx_cfg_take;
  logic rx_cfg_idle;
  align_state_e rx_state;
  logic [1:0] rx_rotation;
  logic tx_drain;
  mode_t tx_line_mode;
  mode_t rx_mode;
  logic rx_mode_valid;
  logic prbs_lock;
  logic [31:0] rx_oh_user;
  logic [15:0] rx_oh_status;
  logic [15:0] latency;
  logic [IRQ_NUM-1:0] irq_set;
  logic irq[2];
  logic snapshot_pulse[2];
  logic [CNT_NUM-1:0][CNT_W-1:0] snapshot_value;

  // ACCESS RESULTS AND HOOKS
  logic [31:0] read_data[2];
  logic read_error[2];
  logic read_ready[2];
  logic hook_tx_apply;
  logic hook_rx_apply;
  logic [IRQ_NUM-1:0] hook_irq_set;
  logic hook_reset;
  logic snapshot_seen[2];
  int cycle;
  int checks;

  for (genvar d = 0; d < 2; d++) begin : g_dut
    msn_regs #(
        .BUILD_SD(d),
        .ENGINES ((d == 0) ? ENGINES_HD : ENGINES_SD)
    ) u_dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_psel         (psel),
        .i_penable      (penable),
        .i_pwrite       (pwrite),
        .i_paddr        (paddr),
        .i_pwdata       (pwdata),
        .i_pstrb        (pstrb),
        .o_prdata       (prdata[d]),
        .o_pready       (pready[d]),
        .o_pslverr      (pslverr[d]),
        .o_tx_srst      (tx_srst[d]),
        .o_rx_srst      (rx_srst[d]),
        .o_tx_active    (tx_active[d]),
        .o_tx_shadow    (tx_shadow[d]),
        .o_tx_pending   (tx_pending[d]),
        .i_tx_apply     (tx_apply),
        .o_rx_active    (rx_active[d]),
        .o_rx_shadow    (rx_shadow[d]),
        .o_rx_pending   (rx_pending[d]),
        .i_rx_apply     (rx_apply),
        .o_rx_request   (rx_request[d]),
        .i_rx_cfg_take  (rx_cfg_take),
        .i_rx_cfg_idle  (rx_cfg_idle),
        .i_rx_state     (rx_state),
        .i_rx_rotation  (rx_rotation),
        .i_tx_drain     (tx_drain),
        .i_tx_line_mode (tx_line_mode),
        .i_rx_mode      (rx_mode),
        .i_rx_mode_valid(rx_mode_valid),
        .i_prbs_lock    (prbs_lock),
        .i_rx_oh_user   (rx_oh_user),
        .i_rx_oh_status (rx_oh_status),
        .i_latency      (latency),
        .i_irq_set      (irq_set),
        .o_irq          (irq[d]),
        .o_snapshot     (snapshot_pulse[d]),
        .i_snapshot     (snapshot_value)
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // Snapshot pulses may only come from a completed CNT_SNAPSHOT write.
  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (snapshot_pulse[d]) begin
        if (!(psel && penable && pwrite && paddr == A_CNT_SNAPSHOT && pstrb[0] && pwdata[0]
              && rst_n)) begin
          $fatal(1, "cycle %0d unexpected snapshot pulse", cycle);
        end
        snapshot_seen[d] <= 1'b1;
      end
    end
  end

  // APB REQUESTER
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable  = 1'b1;
    tx_apply = hook_tx_apply;
    rx_apply = hook_rx_apply;
    irq_set  = hook_irq_set;
    if (hook_reset) begin
      rst_n = 1'b0;
    end
    #1;
    for (int d = 0; d < 2; d++) begin
      read_data[d]  = prdata[d];
      read_error[d] = pslverr[d];
      read_ready[d] = pready[d];
      if (read_ready[d] !== rst_n) begin
        $fatal(1, "cycle %0d pready %b with reset %b", cycle, read_ready[d], rst_n);
      end
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    tx_apply = 1'b0;
    rx_apply = 1'b0;
    irq_set = '0;
    hook_tx_apply = 1'b0;
    hook_rx_apply = 1'b0;
    hook_irq_set = '0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF);
    for (int d = 0; d < 2; d++) begin
      if (read_error[d]) begin
        $fatal(1, "write to %h answered with pslverr", addr);
      end
    end
  endtask

  task automatic check_result(input logic [11:0] addr, input int d, input logic [31:0] expected);
    if (read_error[d]) begin
      $fatal(1, "build %0d read of %h answered with pslverr", d, addr);
    end
    if (read_data[d] !== expected) begin
      $fatal(1, "cycle %0d build %0d read %h = %h, expected %h", cycle, d, addr, read_data[d],
             expected);
    end
    checks++;
  endtask

  // Checks one build (0 HD, 1 SD, 2 both) against an expected read.
  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected, input int build);
    apb(1'b0, addr, 32'h0, 4'h0);
    for (int d = 0; d < 2; d++) begin
      if (build == 2 || build == d) begin
        check_result(addr, d, expected);
      end
    end
  endtask

  // Checks both builds, each against its own expected read.
  task automatic check_read_each(input logic [11:0] addr, input logic [31:0] expected[2]);
    apb(1'b0, addr, 32'h0, 4'h0);
    for (int d = 0; d < 2; d++) begin
      check_result(addr, d, expected[d]);
    end
  endtask

  // Expected sets from register values
  function automatic tx_cfg_t tx_set(logic [31:0] cfg, logic [31:0] user);
    return '{oh_user: user, prbs_en: cfg[8], mode: mode_t'(cfg[5:0])};
  endfunction

  function automatic rx_cfg_t rx_set(logic [31:0] cfg, logic [31:0] passes);
    return '{passes: passes[19:0], tol: cfg[15:12], prbs_check_en: cfg[8], window: cfg[3:0]};
  endfunction

  task automatic expect_tx_active(input int d, input logic [31:0] cfg, input logic [31:0] user);
    check_read(A_TX_ACTIVE, cfg, d);
    if (tx_active[d] !== tx_set(cfg, user)) begin
      $fatal(1, "cycle %0d build %0d transmit active set %h, expected %h with user %h", cycle, d,
             tx_active[d], cfg, user);
    end
    checks++;
  endtask

  task automatic pulse(ref logic signal_ref);
    @(negedge clk);
    signal_ref = 1'b1;
    @(negedge clk);
    signal_ref = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_bit(input logic value, input logic expected, input string what);
    if (value !== expected) begin
      $fatal(1, "cycle %0d %s is %b, expected %b", cycle, what, value, expected);
    end
    checks++;
  endtask

  task automatic clear_irq();
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    check_read(A_IRQ_STATUS, 32'h0, 2);
  endtask

  // Independent form of the receive limit: passes * (W - 1) * 1280 <= E * m. The SD build has no
  // engine limit (engines = 0) and checks the ranges only.
  function automatic logic rx_legal(logic [31:0] cfg, logic [31:0] passes, int engines);
    int window;
    window = int'(cfg[3:0]);
    if (window < 5 || window > 8) return 1'b0;
    for (int k = 0; k < 5; k++) begin
      int p;
      int m;
      p = int'(passes[4*k+:4]);
      m = 256 + 64 * k;
      if (p < 1) return 1'b0;
      if (engines != 0 && p * (window - 1) * 1280 > engines * m) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [31:0] status_expected(logic tx_pend, logic rx_pend);
    logic [31:0] value;
    value = '0;
    value[1:0] = rx_state;
    value[3:2] = rx_rotation;
    value[4] = tx_pend;
    value[5] = rx_pend;
    value[6] = tx_drain;
    value[7] = 1'b0;
    value[13:8] = rx_mode;
    value[14] = rx_mode_valid;
    value[15] = prbs_lock;
    value[21:16] = tx_line_mode;
    return value;
  endfunction

  task automatic randomize_status();
    rx_state = align_state_e'(2'($urandom));
    rx_rotation = 2'($urandom);
    tx_drain = 1'($urandom);
    tx_line_mode = mode_t'(6'($urandom));
    rx_mode = mode_t'(6'($urandom));
    rx_mode_valid = 1'($urandom);
    prbs_lock = 1'($urandom);
    rx_oh_user = $urandom;
    rx_oh_status = 16'($urandom);
    latency = 16'($urandom);
    for (int i = 0; i < CNT_NUM; i++) begin
      snapshot_value[i] = {$urandom, $urandom};
    end
  endtask

  task automatic check_reset_values();
    check_read(A_ID, ID_HD, 0);
    check_read(A_ID, ID_SD, 1);
    check_read_each(A_BUILD_ID, BUILD_ID_RESET);
    check_read(A_CTRL, 32'h0, 2);
    check_read(A_STATUS, status_expected(1'b0, 1'b0), 2);
    check_read(A_IRQ_STATUS, 32'h0, 2);
    check_read(A_IRQ_ENABLE, 32'h0, 2);
    check_read_each(A_TX_CFG, TX_CFG_RESET);
    check_read(A_TX_OH_USER, 32'h0, 2);
    check_read(A_TX_COMMIT, 32'h0, 2);
    check_read_each(A_TX_ACTIVE, TX_CFG_RESET);
    check_read(A_RX_CFG, RX_CFG_RESET, 2);
    check_read(A_RX_PASSES, RX_PASSES_RESET, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_RX_ACTIVE, RX_CFG_RESET, 2);
    check_read(A_RX_PASSES_ACTIVE, RX_PASSES_RESET, 2);
    check_read(A_RX_OH_USER, rx_oh_user, 2);
    check_read(A_RX_OH_STATUS, 32'(rx_oh_status), 2);
    check_read(A_LATENCY, 32'(latency), 2);
    check_read(A_CNT_SNAPSHOT, 32'h0, 2);
    for (int d = 0; d < 2; d++) begin
      expect_bit(tx_srst[d], 1'b0, "tx_srst after reset");
      expect_bit(rx_srst[d], 1'b0, "rx_srst after reset");
      expect_bit(tx_pending[d], 1'b0, "tx_pending after reset");
      expect_bit(rx_pending[d], 1'b0, "rx_pending after reset");
      expect_bit(irq[d], 1'b0, "irq after reset");
      if (tx_active[d] !== tx_set(TX_CFG_RESET[d], 32'h0)) begin
        $fatal(1, "build %0d transmit active set after reset %h", d, tx_active[d]);
      end
      if (rx_active[d] !== rx_set(RX_CFG_RESET, RX_PASSES_RESET)) begin
        $fatal(1, "build %0d receive active set after reset %h", d, rx_active[d]);
      end
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] model [RW_NUM];
    for (int r = 0; r < RW_NUM; r++) begin
      write_reg(RW_ADDR[r], 32'hFFFF_FFFF);
      check_read(RW_ADDR[r], RW_MASK[r], 2);
      write_reg(RW_ADDR[r], 32'h0);
      check_read(RW_ADDR[r], 32'h0, 2);
      model[r] = 32'h0;
      // one byte lane at a time
      for (int b = 0; b < 4; b++) begin
        value = $urandom;
        apb(1'b1, RW_ADDR[r], value, 4'(1 << b));
        model[r] = (model[r] & ~(32'hFF << (8 * b))) | (value & (32'hFF << (8 * b)));
        check_read(RW_ADDR[r], model[r] & RW_MASK[r], 2);
      end
      write_reg(RW_ADDR[r], RW_RESTORE[r]);
    end

    // writes to read-only registers change nothing
    write_reg(A_ID, 32'hFFFF_FFFF);
    write_reg(A_BUILD_ID, 32'hFFFF_FFFF);
    write_reg(A_BUILD_ID, 32'h0);
    for (int b = 0; b < 4; b++) begin
      apb(1'b1, A_BUILD_ID, ~BUILD_ID_RESET[0], 4'(1 << b));
      for (int d = 0; d < 2; d++) begin
        expect_bit(read_error[d], 1'b0, "pslverr on a BUILD_ID byte write");
      end
    end
    write_reg(A_STATUS, 32'hFFFF_FFFF);
    write_reg(A_TX_ACTIVE, 32'hFFFF_FFFF);
    write_reg(A_RX_ACTIVE, 32'hFFFF_FFFF);
    write_reg(A_RX_PASSES_ACTIVE, 32'hFFFF_FFFF);
    write_reg(A_RX_OH_USER, 32'hFFFF_FFFF);
    write_reg(A_RX_OH_STATUS, 32'hFFFF_FFFF);
    write_reg(A_LATENCY, 32'hFFFF_FFFF);
    write_reg(A_CNT_BASE + 12'h008, 32'hFFFF_FFFF);
    check_read(A_ID, ID_HD, 0);
    check_read(A_ID, ID_SD, 1);
    check_read_each(A_BUILD_ID, BUILD_ID_RESET);
    check_read_each(A_TX_ACTIVE, TX_CFG_RESET);
    check_read(A_RX_ACTIVE, RX_CFG_RESET, 2);
    check_read(A_RX_PASSES_ACTIVE, RX_PASSES_RESET, 2);
    check_read(A_CNT_BASE + 12'h008, snapshot_value[1][31:0], 2);
  endtask

  task automatic test_unmapped();
    logic [IRQ_NUM-1:0] irq_held;
    for (int r = 0; r < RW_NUM; r++) begin
      write_reg(RW_ADDR[r], RW_RESTORE[r] ^ (RW_MASK[r] & 32'h0000_0100));
    end
    // datapath bits set, so that a misaligned W1C would show
    irq_held = {IRQ_NUM{1'b1}} << IRQ_SYNC;
    @(negedge clk);
    irq_set = irq_held;
    @(negedge clk);
    irq_set = '0;
    for (int u = 0; u < UNMAPPED_NUM; u++) begin
      apb(1'b0, UNMAPPED[u], 32'h0, 4'h0);
      for (int d = 0; d < 2; d++) begin
        expect_bit(read_error[d], 1'b1, "pslverr on an unmapped read");
        if (read_data[d] !== 32'h0) begin
          $fatal(1, "unmapped read of %h returned %h", UNMAPPED[u], read_data[d]);
        end
      end
      apb(1'b1, UNMAPPED[u], 32'hFFFF_FFFF, 4'hF);
      for (int d = 0; d < 2; d++) begin
        expect_bit(read_error[d], 1'b1, "pslverr on an unmapped write");
      end
    end
    for (int r = 0; r < RW_NUM; r++) begin
      check_read(RW_ADDR[r], RW_RESTORE[r] ^ (RW_MASK[r] & 32'h0000_0100), 2);
      write_reg(RW_ADDR[r], RW_RESTORE[r]);
    end
    check_read(A_IRQ_STATUS, 32'(irq_held), 2);
    check_read(A_TX_COMMIT, 32'h0, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    for (int d = 0; d < 2; d++) begin
      expect_bit(snapshot_seen[d], 1'b0, "snapshot after unmapped writes");
    end
    clear_irq();
  endtask

  task automatic test_status();
    for (int n = 0; n < 50; n++) begin
      randomize_status();
      check_read(A_STATUS, status_expected(1'b0, 1'b0), 2);
      check_read(A_RX_OH_USER, rx_oh_user, 2);
      check_read(A_RX_OH_STATUS, 32'(rx_oh_status), 2);
      check_read(A_LATENCY, 32'(latency), 2);
    end
  endtask

  task automatic test_irq();
    logic [IRQ_NUM-1:0] expected;
    // datapath bits, one at a time
    for (int k = IRQ_SYNC; k < IRQ_NUM; k++) begin
      @(negedge clk);
      irq_set = IRQ_NUM'(1) << k;
      @(negedge clk);
      irq_set = '0;
      check_read(A_IRQ_STATUS, 32'(1) << k, 2);
      for (int d = 0; d < 2; d++) begin
        expect_bit(irq[d], 1'b0, "irq with nothing enabled");
      end
      write_reg(A_IRQ_ENABLE, 32'(1) << k);
      for (int d = 0; d < 2; d++) begin
        expect_bit(irq[d], 1'b1, "irq with its bit enabled");
      end
      write_reg(A_IRQ_ENABLE, ~(32'(1) << k));
      for (int d = 0; d < 2; d++) begin
        expect_bit(irq[d], 1'b0, "irq with another bit enabled");
      end
      write_reg(A_IRQ_STATUS, 32'(1) << k);
      check_read(A_IRQ_STATUS, 32'h0, 2);
      write_reg(A_IRQ_ENABLE, 32'h0);
    end

    // W1C honours the byte strobes
    @(negedge clk);
    irq_set = {IRQ_NUM{1'b1}} & ~IRQ_NUM'(4'hF);
    @(negedge clk);
    irq_set  = '0;
    expected = {IRQ_NUM{1'b1}} & ~IRQ_NUM'(4'hF);
    apb(1'b1, A_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0010);
    expected[IRQ_NUM-1:8] = '0;
    check_read(A_IRQ_STATUS, 32'(expected), 2);
    write_reg(A_IRQ_STATUS, 32'h0000_0030);
    expected[5:4] = '0;
    check_read(A_IRQ_STATUS, 32'(expected), 2);
    write_reg(A_IRQ_ENABLE, 32'h0000_3FFF);
    for (int d = 0; d < 2; d++) begin
      expect_bit(irq[d], 1'b1, "irq with bits left");
    end

    // a clear in the cycle the hardware sets the bit leaves it set
    clear_irq();
    @(negedge clk);
    irq_set = IRQ_NUM'(1) << IRQ_LOF;
    @(negedge clk);
    irq_set = '0;
    hook_irq_set = IRQ_NUM'(1) << IRQ_LOF;
    write_reg(A_IRQ_STATUS, 32'(1) << IRQ_LOF);
    check_read(A_IRQ_STATUS, 32'(1) << IRQ_LOF, 2);
    hook_irq_set = IRQ_NUM'(1) << IRQ_SYNC;
    write_reg(A_IRQ_STATUS, 32'(1) << IRQ_LOF);
    check_read(A_IRQ_STATUS, 32'(1) << IRQ_SYNC, 2);
    clear_irq();
    for (int d = 0; d < 2; d++) begin
      expect_bit(irq[d], 1'b0, "irq after clearing");
    end
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  // Directed commit cases for build d with sets that only build d takes. The other build
  // rejects every commit here, so its active set keeps its reset value.
  task automatic tx_commit_cases(input int d);
    logic [31:0] cfg_a;
    logic [31:0] cfg_b;
    int other;
    cfg_a = TX_SET_A[d];
    cfg_b = TX_SET_B[d];
    other = 1 - d;

    // commit, pending, apply at a frame boundary
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_OH_USER, 32'h1111_0001);
    write_reg(A_TX_COMMIT, 32'h1);
    check_read(A_TX_COMMIT, 32'h1, d);
    check_read(A_STATUS, status_expected(1'b1, 1'b0), d);
    expect_bit(tx_pending[d], 1'b1, "tx_pending after commit");
    if (tx_shadow[d] !== tx_set(cfg_a, 32'h1111_0001)) begin
      $fatal(1, "build %0d transmit shadow output %h", d, tx_shadow[d]);
    end
    expect_tx_active(d, TX_CFG_RESET[d], 32'h0);
    pulse(tx_apply);
    expect_tx_active(d, cfg_a, 32'h1111_0001);
    check_read(A_TX_COMMIT, 32'h0, d);
    check_read(A_IRQ_STATUS, 32'h1, d);
    clear_irq();

    // an apply with nothing pending does nothing
    pulse(tx_apply);
    check_read(A_IRQ_STATUS, 32'h0, 2);
    expect_tx_active(d, cfg_a, 32'h1111_0001);

    // a second commit while one is pending leaves one; the shadow at the boundary applies
    write_reg(A_TX_CFG, cfg_b);
    write_reg(A_TX_COMMIT, 32'h1);
    write_reg(A_TX_OH_USER, 32'h2222_0002);
    write_reg(A_TX_COMMIT, 32'h1);
    check_read(A_TX_COMMIT, 32'h1, d);
    pulse(tx_apply);
    expect_tx_active(d, cfg_b, 32'h2222_0002);
    check_read(A_TX_COMMIT, 32'h0, d);
    check_read(A_IRQ_STATUS, 32'h1, d);
    clear_irq();
    pulse(tx_apply);
    check_read(A_IRQ_STATUS, 32'h0, d);

    // shadow writes in the apply cycle are kept for the next commit
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_COMMIT, 32'h1);
    hook_tx_apply = 1'b1;
    write_reg(A_TX_CFG, cfg_b);
    expect_tx_active(d, cfg_a, 32'h2222_0002);
    check_read(A_TX_CFG, cfg_b, d);
    check_read(A_TX_COMMIT, 32'h0, d);
    write_reg(A_TX_COMMIT, 32'h1);
    hook_tx_apply = 1'b1;
    write_reg(A_TX_OH_USER, 32'h3333_0003);
    expect_tx_active(d, cfg_b, 32'h2222_0002);
    check_read(A_TX_OH_USER, 32'h3333_0003, d);
    check_read(A_TX_COMMIT, 32'h0, d);
    write_reg(A_TX_COMMIT, 32'h1);
    pulse(tx_apply);
    expect_tx_active(d, cfg_b, 32'h3333_0003);
    clear_irq();

    // a commit in the apply cycle stays pending and the shadow applies again
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_COMMIT, 32'h1);
    hook_tx_apply = 1'b1;
    write_reg(A_TX_COMMIT, 32'h1);
    expect_tx_active(d, cfg_a, 32'h3333_0003);
    check_read(A_TX_COMMIT, 32'h1, d);
    check_read(A_IRQ_STATUS, 32'h1, d);
    clear_irq();
    write_reg(A_TX_CFG, cfg_b);
    pulse(tx_apply);
    expect_tx_active(d, cfg_b, 32'h3333_0003);
    check_read(A_TX_COMMIT, 32'h0, d);
    check_read(A_IRQ_STATUS, 32'h1, d);
    clear_irq();
    pulse(tx_apply);
    check_read(A_IRQ_STATUS, 32'h0, d);

    // check again at the apply, with an invalid mode and with the other build's mode
    for (int k = 0; k < 2; k++) begin
      write_reg(A_TX_CFG, cfg_a);
      write_reg(A_TX_COMMIT, 32'h1);
      check_read(A_TX_COMMIT, 32'h1, d);
      write_reg(A_TX_CFG, (k == 0) ? 32'h0000_003F : TX_CFG_RESET[other]);
      pulse(tx_apply);
      expect_tx_active(d, cfg_b, 32'h3333_0003);
      check_read(A_TX_COMMIT, 32'h0, d);
      check_read(A_IRQ_STATUS, 32'h2, d);
      clear_irq();
    end

    // a rejected commit clears the pending one
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_COMMIT, 32'h1);
    write_reg(A_TX_CFG, 32'h0000_000A);
    write_reg(A_TX_COMMIT, 32'h1);
    check_read(A_TX_COMMIT, 32'h0, d);
    check_read(A_IRQ_STATUS, 32'h2, d);
    pulse(tx_apply);
    expect_tx_active(d, cfg_b, 32'h3333_0003);
    check_read(A_IRQ_STATUS, 32'h2, d);
    clear_irq();

    // a clear of TX_CFG_APPLIED in the apply cycle leaves it set
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_COMMIT, 32'h1);
    pulse(tx_apply);
    check_read(A_IRQ_STATUS, 32'h1, d);
    write_reg(A_TX_COMMIT, 32'h1);
    hook_tx_apply = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h1);
    check_read(A_IRQ_STATUS, 32'h1, d);
    check_read(A_TX_COMMIT, 32'h0, d);
    clear_irq();

    // soft reset: a commit applies in the cycle after it
    write_reg(A_CTRL, 32'h1);
    for (int b = 0; b < 2; b++) begin
      expect_bit(tx_srst[b], 1'b1, "tx_srst in the cycle after the write");
      expect_bit(rx_srst[b], 1'b0, "rx_srst after a transmit soft reset write");
    end
    write_reg(A_TX_CFG, cfg_b);
    write_reg(A_TX_COMMIT, 32'h1);
    @(negedge clk);
    expect_bit(tx_pending[d], 1'b1, "tx_pending in the cycle after a commit in soft reset");
    @(negedge clk);
    expect_bit(tx_pending[d], 1'b0, "tx_pending two cycles after a commit in soft reset");
    if (tx_active[d] !== tx_set(cfg_b, 32'h3333_0003)) begin
      $fatal(1, "build %0d commit in soft reset not applied", d);
    end
    expect_tx_active(d, cfg_b, 32'h3333_0003);
    check_read(A_IRQ_STATUS, 32'h1, d);
    write_reg(A_CTRL, 32'h0);
    clear_irq();

    // soft reset written while a commit is pending
    write_reg(A_TX_CFG, cfg_a);
    write_reg(A_TX_COMMIT, 32'h1);
    idle(3);
    expect_bit(tx_pending[d], 1'b1, "tx_pending before the soft reset");
    write_reg(A_CTRL, 32'h1);
    @(negedge clk);
    expect_bit(tx_srst[d], 1'b1, "tx_srst in the cycle after the write");
    expect_bit(tx_pending[d], 1'b1, "tx_pending as the soft reset takes effect");
    @(negedge clk);
    expect_bit(tx_pending[d], 1'b0, "tx_pending after the soft reset took effect");
    if (tx_active[d] !== tx_set(cfg_a, 32'h3333_0003)) begin
      $fatal(1, "build %0d pending set not applied after the soft reset", d);
    end
    write_reg(A_CTRL, 32'h0);
    expect_tx_active(d, cfg_a, 32'h3333_0003);
    check_read(A_IRQ_STATUS, 32'h1, d);
    clear_irq();

    // the other build took none of these sets
    expect_tx_active(other, TX_CFG_RESET[other], 32'h0);
    check_read(A_TX_COMMIT, 32'h0, other);
  endtask

  task automatic test_tx_commit();
    logic [31:0] active_cfg [2];
    logic [31:0] active_user[2];

    // only a write of 1 to bit 0 with its strobe commits
    write_reg(A_TX_CFG, TX_SET_A[0]);
    write_reg(A_TX_COMMIT, 32'hFFFF_FFFE);
    apb(1'b1, A_TX_COMMIT, 32'h1, 4'hE);
    check_read(A_TX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h0, 2);

    // each build takes its own code and rejects the other at the commit
    write_reg(A_TX_OH_USER, 32'hCAFE_F00D);
    check_read_each(A_TX_ACTIVE, TX_CFG_RESET);
    write_reg(A_TX_COMMIT, 32'h1);
    check_read_each(A_TX_COMMIT, '{32'h1, 32'h0});
    check_read_each(A_STATUS, '{status_expected(1'b1, 1'b0), status_expected(1'b0, 1'b0)});
    check_read_each(A_IRQ_STATUS, '{32'h0, 32'h2});
    pulse(tx_apply);
    expect_tx_active(0, TX_SET_A[0], 32'hCAFE_F00D);
    expect_tx_active(1, TX_CFG_RESET[1], 32'h0);
    check_read(A_TX_COMMIT, 32'h0, 2);
    check_read_each(A_IRQ_STATUS, '{32'h1, 32'h2});
    clear_irq();

    write_reg(A_TX_CFG, TX_SET_A[1]);
    write_reg(A_TX_COMMIT, 32'h1);
    check_read_each(A_TX_COMMIT, '{32'h0, 32'h1});
    check_read_each(A_IRQ_STATUS, '{32'h2, 32'h0});
    pulse(tx_apply);
    expect_tx_active(0, TX_SET_A[0], 32'hCAFE_F00D);
    expect_tx_active(1, TX_SET_A[1], 32'hCAFE_F00D);
    check_read(A_TX_COMMIT, 32'h0, 2);
    check_read_each(A_IRQ_STATUS, '{32'h2, 32'h1});
    clear_irq();

    // modes that neither build takes
    for (int n = 0; n < 5; n++) begin
      logic [5:0] mode;
      case (n)
        0: mode = 6'h0A;  // m select 5
        1: mode = 6'h30;  // t select 3
        2: mode = 6'h3E;
        3: mode = 6'h03;  // SD code with an m select
        default: mode = 6'h11;  // SD code with a t select
      endcase
      write_reg(A_TX_CFG, {26'h0, mode});
      write_reg(A_TX_COMMIT, 32'h1);
      check_read(A_TX_COMMIT, 32'h0, 2);
      check_read(A_IRQ_STATUS, 32'h2, 2);
      clear_irq();
    end
    pulse(tx_apply);
    check_read(A_IRQ_STATUS, 32'h0, 2);
    expect_tx_active(0, TX_SET_A[0], 32'hCAFE_F00D);
    expect_tx_active(1, TX_SET_A[1], 32'hCAFE_F00D);

    // a commit one build rejects clears the commit pending there
    for (int d = 0; d < 2; d++) begin
      active_cfg[d]  = TX_SET_A[d];
      active_user[d] = 32'hCAFE_F00D;
    end
    for (int d = 0; d < 2; d++) begin
      write_reg(A_TX_OH_USER, 32'h0BAD_0000 + 32'(d));
      write_reg(A_TX_CFG, TX_SET_B[d]);
      write_reg(A_TX_COMMIT, 32'h1);
      write_reg(A_TX_CFG, TX_SET_B[1-d]);
      write_reg(A_TX_COMMIT, 32'h1);
      check_read(A_TX_COMMIT, 32'h0, d);
      check_read(A_TX_COMMIT, 32'h1, 1 - d);
      check_read(A_IRQ_STATUS, 32'h2, 2);
      pulse(tx_apply);
      active_cfg[1-d]  = TX_SET_B[1-d];
      active_user[1-d] = 32'h0BAD_0000 + 32'(d);
      for (int b = 0; b < 2; b++) begin
        expect_tx_active(b, active_cfg[b], active_user[b]);
      end
      check_read(A_IRQ_STATUS, 32'h2, d);
      check_read(A_IRQ_STATUS, 32'h3, 1 - d);
      clear_irq();
    end

    // the directed cases, each build from reset
    for (int d = 0; d < 2; d++) begin
      apply_reset(2);
      check_reset_values();
      tx_commit_cases(d);
    end
  endtask

  task automatic test_rx_commit();
    logic [31:0] cfg;
    logic [31:0] passes;
    logic [31:0] active_cfg[2];
    logic [31:0] active_passes[2];
    logic legal[2];
    int accepted[2];
    int rejected[2];

    // directed: commit, apply, shadow write in the apply cycle
    write_reg(A_RX_CFG, 32'h0000_3106);
    write_reg(A_RX_PASSES, 32'h0001_1111);
    write_reg(A_RX_COMMIT, 32'hFFFF_FFFE);
    apb(1'b1, A_RX_COMMIT, 32'h1, 4'hE);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h0, 2);
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_COMMIT, 32'h1, 2);
    check_read(A_STATUS, status_expected(1'b0, 1'b1), 2);
    check_read(A_RX_ACTIVE, RX_CFG_RESET, 2);
    hook_rx_apply = 1'b1;
    write_reg(A_RX_PASSES, 32'h0002_1111);
    check_read(A_RX_ACTIVE, 32'h0000_3106, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0001_1111, 2);
    check_read(A_RX_PASSES, 32'h0002_1111, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    for (int d = 0; d < 2; d++) begin
      if (rx_active[d] !== rx_set(32'h0000_3106, 32'h0001_1111)) begin
        $fatal(1, "build %0d receive active output %h", d, rx_active[d]);
      end
    end
    clear_irq();

    // soft reset applies the pending set at once
    write_reg(A_CTRL, 32'h2);
    for (int d = 0; d < 2; d++) begin
      expect_bit(rx_srst[d], 1'b1, "rx_srst in the cycle after the write");
      expect_bit(tx_srst[d], 1'b0, "tx_srst after a receive soft reset write");
    end
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_PASSES_ACTIVE, 32'h0002_1111, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    write_reg(A_CTRL, 32'h0);
    clear_irq();

    // a commit in the apply cycle stays pending and the shadow applies again
    write_reg(A_RX_CFG, 32'h0000_5105);
    write_reg(A_RX_COMMIT, 32'h1);
    hook_rx_apply = 1'b1;
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_ACTIVE, 32'h0000_5105, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0002_1111, 2);
    check_read(A_RX_COMMIT, 32'h1, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    clear_irq();
    write_reg(A_RX_PASSES, 32'h0001_1111);
    pulse(rx_apply);
    check_read(A_RX_ACTIVE, 32'h0000_5105, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0001_1111, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    clear_irq();
    pulse(rx_apply);
    check_read(A_IRQ_STATUS, 32'h0, 2);

    // check again at the apply, here with passes 0 at m = 320
    write_reg(A_RX_CFG, 32'h0000_3106);
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_COMMIT, 32'h1, 2);
    write_reg(A_RX_PASSES, 32'h0001_1101);
    pulse(rx_apply);
    check_read(A_RX_ACTIVE, 32'h0000_5105, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0001_1111, 2);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h8, 2);
    clear_irq();

    // a rejected commit, here with window 4, clears the pending one
    write_reg(A_RX_PASSES, 32'h0002_1111);
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_COMMIT, 32'h1, 2);
    write_reg(A_RX_CFG, 32'h0000_3104);
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read(A_IRQ_STATUS, 32'h8, 2);
    pulse(rx_apply);
    check_read(A_RX_ACTIVE, 32'h0000_5105, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0001_1111, 2);
    check_read(A_IRQ_STATUS, 32'h8, 2);
    clear_irq();

    // soft reset written while a commit is pending
    write_reg(A_RX_CFG, 32'h0000_3106);
    write_reg(A_RX_COMMIT, 32'h1);
    idle(3);
    for (int d = 0; d < 2; d++) begin
      expect_bit(rx_pending[d], 1'b1, "rx_pending before the soft reset");
    end
    write_reg(A_CTRL, 32'h2);
    @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      expect_bit(rx_srst[d], 1'b1, "rx_srst in the cycle after the write");
      expect_bit(rx_pending[d], 1'b1, "rx_pending as the soft reset takes effect");
    end
    @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      expect_bit(rx_pending[d], 1'b0, "rx_pending after the soft reset took effect");
      if (rx_active[d] !== rx_set(32'h0000_3106, 32'h0002_1111)) begin
        $fatal(1, "build %0d pending receive set not applied after the soft reset", d);
      end
    end
    write_reg(A_CTRL, 32'h0);
    check_read(A_RX_ACTIVE, 32'h0000_3106, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0002_1111, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    clear_irq();

    // another W waits in the HD build until the decoder loads it, and applies at once in SD
    rx_cfg_take = 1'b0;
    rx_cfg_idle = 1'b0;
    write_reg(A_RX_CFG, 32'h0000_5107);
    write_reg(A_RX_COMMIT, 32'h1);
    pulse(rx_apply);
    check_read(A_RX_COMMIT, 32'h0, 2);
    check_read_each(A_RX_ACTIVE, '{32'h0000_3106, 32'h0000_5107});
    check_read_each(A_IRQ_STATUS, '{32'h0, 32'h4});
    check_read_each(A_STATUS, '{status_expected(1'b0, 1'b0) | 32'h80, status_expected(1'b0, 1'b0)});
    for (int d = 0; d < 2; d++) begin
      if (rx_request[d] !== rx_set(32'h0000_5107, 32'h0002_1111)) begin
        $fatal(1, "build %0d receive set offered to the decoder %h", d, rx_request[d]);
      end
    end
    pulse(rx_cfg_take);
    check_read(A_RX_ACTIVE, 32'h0000_5107, 2);
    check_read(A_RX_PASSES_ACTIVE, 32'h0002_1111, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    check_read(A_STATUS, status_expected(1'b0, 1'b0), 2);
    clear_irq();
    rx_cfg_idle = 1'b1;
    rx_cfg_take = 1'b1;
    write_reg(A_RX_CFG, 32'h0000_3106);
    write_reg(A_RX_COMMIT, 32'h1);
    pulse(rx_apply);
    check_read(A_RX_ACTIVE, 32'h0000_3106, 2);
    check_read(A_IRQ_STATUS, 32'h4, 2);
    clear_irq();

    // random configurations against the limit
    for (int d = 0; d < 2; d++) begin
      active_cfg[d] = 32'h0000_3106;
      active_passes[d] = 32'h0002_1111;
      accepted[d] = 0;
      rejected[d] = 0;
    end
    for (int n = 0; n < RX_CFG_TRIALS; n++) begin
      cfg = {16'h0, 4'($urandom), 3'h0, 1'($urandom), 4'h0, 4'($urandom)};
      if ($urandom_range(3) != 0) begin
        cfg[3:0] = 4'(5 + $urandom_range(3));
      end
      passes = '0;
      for (int k = 0; k < 5; k++) begin
        if (n % 5 < 2) begin
          passes[4*k+:4] = ($urandom_range(9) == 0) ? 4'd2 : 4'd1;
        end else begin
          passes[4*k+:4] = ($urandom_range(7) == 0) ? 4'($urandom) : 4'(1 + $urandom_range(3));
        end
      end
      write_reg(A_RX_CFG, cfg);
      write_reg(A_RX_PASSES, passes);
      write_reg(A_RX_COMMIT, 32'h1);
      legal[0] = rx_legal(cfg, passes, ENGINES_HD);
      legal[1] = rx_legal(cfg, passes, 0);
      for (int d = 0; d < 2; d++) begin
        check_read(A_RX_COMMIT, 32'(legal[d]), d);
        check_read(A_IRQ_STATUS, legal[d] ? 32'h0 : 32'h8, d);
      end
      if ($urandom_range(1) == 0) begin
        pulse(rx_apply);
      end else begin
        write_reg(A_CTRL, 32'h2);
        write_reg(A_CTRL, 32'h0);
      end
      for (int d = 0; d < 2; d++) begin
        if (legal[d]) begin
          active_cfg[d] = cfg;
          active_passes[d] = passes;
          accepted[d]++;
        end else begin
          rejected[d]++;
        end
        check_read(A_RX_ACTIVE, active_cfg[d], d);
        check_read(A_RX_PASSES_ACTIVE, active_passes[d], d);
        check_read(A_IRQ_STATUS, legal[d] ? 32'h4 : 32'h8, d);
      end
      clear_irq();
    end
    for (int d = 0; d < 2; d++) begin
      if (accepted[d] < RX_CFG_TRIALS / 10 || rejected[d] < RX_CFG_TRIALS / 10) begin
        $fatal(1, "build %0d: %0d accepted and %0d rejected is too one-sided", d, accepted[d],
               rejected[d]);
      end
    end

    // limit edges at E = 64: W = 7 allows passes 2, 2, 3, 3, 4 and no more
    write_reg(A_RX_CFG, 32'h0000_6007);
    write_reg(A_RX_PASSES, 32'h0004_3322);
    write_reg(A_RX_COMMIT, 32'h1);
    check_read(A_RX_COMMIT, 32'h1, 0);
    pulse(rx_apply);
    clear_irq();
    for (int k = 0; k < 5; k++) begin
      write_reg(A_RX_PASSES, 32'h0004_3322 + (32'h1 << (4 * k)));
      write_reg(A_RX_COMMIT, 32'h1);
      check_read(A_RX_COMMIT, 32'h0, 0);
      check_read(A_IRQ_STATUS, 32'h8, 0);
      clear_irq();
    end
    write_reg(A_RX_PASSES, 32'h0004_3322);
    clear_irq();
  endtask

  task automatic test_counters();
    randomize_status();
    for (int i = 0; i < CNT_NUM; i++) begin
      check_read(A_CNT_BASE + 12'(8 * i), snapshot_value[i][31:0], 2);
      check_read(A_CNT_BASE + 12'(8 * i + 4), snapshot_value[i][63:32], 2);
    end
    // only a write of 1 to bit 0 with its strobe takes a snapshot
    apb(1'b1, A_CNT_SNAPSHOT, 32'h0000_0000, 4'hF);
    apb(1'b1, A_CNT_SNAPSHOT, 32'h0000_0001, 4'hE);
    apb(1'b1, A_CNT_SNAPSHOT, 32'hFFFF_FFFE, 4'hF);
    apb(1'b0, A_CNT_SNAPSHOT, 32'h0000_0001, 4'h0);
    for (int d = 0; d < 2; d++) begin
      expect_bit(snapshot_seen[d], 1'b0, "snapshot without a write of 1");
    end
    write_reg(A_CNT_SNAPSHOT, 32'h1);
    for (int d = 0; d < 2; d++) begin
      expect_bit(snapshot_seen[d], 1'b1, "snapshot after a write of 1");
      snapshot_seen[d] = 1'b0;
    end
    check_read(A_CNT_SNAPSHOT, 32'h0, 2);
  endtask

  task automatic test_reset_in_access();
    write_reg(A_CTRL, 32'h3);
    write_reg(A_IRQ_ENABLE, 32'h3FFF);
    write_reg(A_TX_CFG, 32'h0000_0110);
    write_reg(A_TX_COMMIT, 32'h1);
    pulse(tx_apply);
    write_reg(A_RX_PASSES, 32'h0001_1111);
    @(negedge clk);
    irq_set = '1 << IRQ_SYNC;
    @(negedge clk);
    irq_set = '0;

    // reset asserted in the access phase of a write
    hook_reset = 1'b1;
    apb(1'b1, A_TX_OH_USER, 32'h1234_5678, 4'hF);
    hook_reset = 1'b0;
    repeat (3) begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b1;
      #1;
      for (int d = 0; d < 2; d++) begin
        expect_bit(pready[d], 1'b0, "pready in reset");
        expect_bit(pslverr[d], 1'b0, "pslverr in reset");
      end
    end
    // setup phase in the first cycle after reset
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_TX_CFG;
    @(negedge clk);
    penable = 1'b1;
    #1;
    for (int d = 0; d < 2; d++) begin
      expect_bit(pready[d], 1'b1, "pready in the second cycle after reset");
      if (prdata[d] !== TX_CFG_RESET[d]) begin
        $fatal(1, "build %0d first read after reset returned %h", d, prdata[d]);
      end
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check_reset_values();
    check_read(A_TX_OH_USER, 32'h0, 2);

    // access phase in the first cycle after reset
    apply_reset(2);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_IRQ_ENABLE;
    pwdata = 32'h0000_0ABC;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    for (int d = 0; d < 2; d++) begin
      expect_bit(pready[d], 1'b1, "pready in the first cycle after reset");
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check_read(A_IRQ_ENABLE, 32'h0000_0ABC, 2);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_random();
    logic [31:0] model [RW_NUM];
    logic [31:0] value;
    logic [ 3:0] strb;
    for (int r = 0; r < RW_NUM; r++) begin
      model[r] = RW_RESTORE[r];
      write_reg(RW_ADDR[r], RW_RESTORE[r]);
    end
    for (int n = 0; n < RANDOM_ACCESSES; n++) begin
      int r;
      int action;
      r = $urandom_range(RW_NUM - 1);
      if (RW_ADDR[r] == A_CTRL && $urandom_range(3) != 0) begin
        continue;
      end
      action = $urandom_range(5);
      case (action)
        0, 1: begin
          value = $urandom;
          strb  = 4'($urandom);
          apb(1'b1, RW_ADDR[r], value, strb);
          for (int b = 0; b < 4; b++) begin
            if (strb[b]) begin
              model[r][8*b+:8] = value[8*b+:8];
            end
          end
        end
        2, 3: check_read(RW_ADDR[r], model[r] & RW_MASK[r], 2);
        4: begin
          apb($urandom_range(1) == 1, UNMAPPED[$urandom_range(UNMAPPED_NUM-1)], $urandom, 4'hF);
          for (int d = 0; d < 2; d++) begin
            expect_bit(read_error[d], 1'b1, "pslverr on an unmapped access");
          end
        end
        default: begin
          randomize_status();
          check_read(A_STATUS, status_expected(1'b0, 1'b0), 2);
          check_read_each(A_BUILD_ID, BUILD_ID_RESET);
        end
      endcase
    end
    for (int r = 0; r < RW_NUM; r++) begin
      check_read(RW_ADDR[r], model[r] & RW_MASK[r], 2);
      write_reg(RW_ADDR[r], RW_RESTORE[r]);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    tx_apply = 1'b0;
    rx_apply = 1'b0;
    irq_set = '0;
    hook_tx_apply = 1'b0;
    hook_rx_apply = 1'b0;
    hook_irq_set = '0;
    hook_reset = 1'b0;
    snapshot_seen = '{1'b0, 1'b0};
    rx_state = ALIGN_HUNT;
    rx_rotation = '0;
    tx_drain = 1'b0;
    rx_cfg_take = 1'b1;
    rx_cfg_idle = 1'b1;
    tx_line_mode = MODE_RESET;
    rx_mode = mode_t'(6'h0);
    rx_mode_valid = 1'b0;
    prbs_lock = 1'b0;
    rx_oh_user = '0;
    rx_oh_status = '0;
    latency = '0;
    snapshot_value = '0;
    idle(2);
    apply_reset(3);

    check_reset_values();
    randomize_status();
    check_reset_values();
    test_read_write();
    test_unmapped();
    test_status();
    test_irq();
    test_tx_commit();
    test_rx_commit();
    test_counters();
    test_reset_in_access();
    test_random();

    $display("TEST PASSED");
    $finish;
  end

endmodule
