// APB register block with shadowed configuration, status, interrupts and counter views.
module msn_regs
  import msn_pkg::*;
#(
    parameter  int BUILD_SD   = 0,
    parameter  int ENGINES    = 64,
    localparam int APB_ADDR_W = 12,
    localparam int APB_DATA_W = 32
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // APB
    input  logic                                       i_psel,
    input  logic                                       i_penable,
    input  logic                                       i_pwrite,
    input  logic         [  APB_ADDR_W-1:0]            i_paddr,
    input  logic         [  APB_DATA_W-1:0]            i_pwdata,
    input  logic         [APB_DATA_W/8-1:0]            i_pstrb,
    output logic         [  APB_DATA_W-1:0]            o_prdata,
    output logic                                       o_pready,
    output logic                                       o_pslverr,
    // SOFT RESETS
    output logic                                       o_tx_srst,
    output logic                                       o_rx_srst,
    // TRANSMIT CONFIGURATION
    output tx_cfg_t                                    o_tx_active,
    output tx_cfg_t                                    o_tx_shadow,
    output logic                                       o_tx_pending,
    input  logic                                       i_tx_apply,
    // RECEIVE CONFIGURATION
    output rx_cfg_t                                    o_rx_active,
    output rx_cfg_t                                    o_rx_shadow,
    output logic                                       o_rx_pending,
    input  logic                                       i_rx_apply,
    output rx_cfg_t                                    o_rx_request,
    input  logic                                       i_rx_cfg_take,
    input  logic                                       i_rx_cfg_idle,
    // STATUS
    input  align_state_e                               i_rx_state,
    input  logic         [             1:0]            i_rx_rotation,
    input  logic                                       i_tx_drain,
    input  mode_t                                      i_tx_line_mode,
    input  mode_t                                      i_rx_mode,
    input  logic                                       i_rx_mode_valid,
    input  logic                                       i_prbs_lock,
    input  logic         [            31:0]            i_rx_oh_user,
    input  logic         [            15:0]            i_rx_oh_status,
    input  logic         [            15:0]            i_latency,
    // INTERRUPTS
    input  logic         [     IRQ_NUM-1:0]            i_irq_set,
    output logic                                       o_irq,
    // COUNTERS
    output logic                                       o_snapshot,
    input  logic         [     CNT_NUM-1:0][CNT_W-1:0] i_snapshot
);

  localparam int BYTES = APB_DATA_W / 8;

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD_ID = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_OH_USER = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_COMMIT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_ACTIVE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_CFG = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_PASSES = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_COMMIT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_ACTIVE = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_PASSES_ACTIVE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_OH_USER = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_OH_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_LATENCY = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SNAPSHOT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h100;

  localparam int CNT_SEL_W = $clog2(CNT_NUM);
  localparam int CNT_SPAN_W = CNT_SEL_W + 3;  // 8 bytes per counter

  localparam logic [APB_DATA_W-1:0] ID_HD = 32'h4D53_0001;
  localparam logic [APB_DATA_W-1:0] ID_SD = 32'h4D53_0002;
  localparam build_id_t BUILD_ID = '{
      major: VERSION_MAJOR,
      minor: VERSION_MINOR,
      engines: ID_ENGINES_W'(ENGINES),
      build: (BUILD_SD != 0) ? ID_BUILD_SD : ID_BUILD_HD
  };

  // FIELD POSITIONS
  localparam int CTRL_TX_SRST = 0;
  localparam int CTRL_RX_SRST = 1;
  localparam int TX_CFG_MODE_LSB = 0;
  localparam int TX_CFG_PRBS_EN = 8;
  localparam int RX_CFG_WINDOW_LSB = 0;
  localparam int RX_CFG_PRBS_CHK_EN = 8;
  localparam int RX_CFG_TOL_LSB = 12;
  localparam int MODE_W = $bits(mode_t);
  localparam int RX_PASSES_W = NUM_M * PASSES_W;

  // RECEIVE LIMIT
  localparam int WINDOW_MIN = 5;
  localparam int WINDOW_MAX = 8;
  localparam int LINE_BITS = 1280;

  localparam rx_cfg_t RX_CFG_RESET = '{
      passes: 20'h4_3322,
      tol: 4'd6,
      prbs_check_en: 1'b0,
      window: 4'd7
  };
  localparam tx_cfg_t TX_CFG_RESET = '{
      oh_user: 32'h0,
      prbs_en: 1'b0,
      mode: (BUILD_SD != 0) ? MODE_RESET_SD : MODE_RESET
  };

  // APB ACCESS
  logic                     access;
  logic                     write;
  logic                     mapped;
  logic    [APB_DATA_W-1:0] write_mask;
  logic    [APB_DATA_W-1:0] write_bits;
  logic    [APB_DATA_W-1:0] read_data;
  logic                     cnt_hit;
  logic    [ CNT_SEL_W-1:0] cnt_sel;

  // REGISTERS
  logic    [           1:0] ctrl_r;
  logic    [           1:0] ctrl_nxt;
  logic    [   IRQ_NUM-1:0] irq_status_r;
  logic    [   IRQ_NUM-1:0] irq_status_nxt;
  logic    [   IRQ_NUM-1:0] irq_enable_r;
  logic    [   IRQ_NUM-1:0] irq_enable_nxt;
  tx_cfg_t                  tx_shadow_r;
  tx_cfg_t                  tx_shadow_nxt;
  tx_cfg_t                  tx_active_r;
  tx_cfg_t                  tx_active_nxt;
  logic                     tx_pending_r;
  logic                     tx_pending_nxt;
  rx_cfg_t                  rx_shadow_r;
  rx_cfg_t                  rx_shadow_nxt;
  rx_cfg_t                  rx_active_r;
  rx_cfg_t                  rx_active_nxt;
  logic                     rx_pending_r;
  logic                     rx_pending_nxt;
  rx_cfg_t                  rx_waiting_r;  // applied set held for an empty window
  rx_cfg_t                  rx_waiting_nxt;
  logic                     rx_wait_r;
  logic                     rx_wait_nxt;

  // COMMIT AND APPLY
  logic                     tx_commit;
  logic                     tx_shadow_ok;
  logic                     tx_apply;
  logic                     rx_commit;
  logic                     rx_shadow_ok;
  logic                     rx_apply;
  logic                     rx_take;
  logic                     rx_apply_now;
  logic                     rx_apply_wait;
  rx_cfg_t                  rx_in_force;
  logic    [   IRQ_NUM-1:0] irq_own_set;
  logic    [   IRQ_NUM-1:0] irq_clear;

  // LEGAL SETS
  function automatic logic tx_mode_legal(mode_t mode);
    code_e build_code;
    build_code = (BUILD_SD != 0) ? CODE_SD : CODE_HD;
    return mode_valid(mode) && (mode.code == build_code);
  endfunction

  // The limit passes * (W - 1) * 1280 <= ENGINES * m is checked for each legal W with
  // constant products only. The SD build has no engine limit and keeps only the ranges.
  function automatic logic rx_cfg_legal(logic [WINDOW_W-1:0] window_size,
                                        logic [NUM_M-1:0][PASSES_W-1:0] passes);
    logic legal;
    int   decode_limit;
    int   decode_load;
    legal = (int'(window_size) >= WINDOW_MIN) && (int'(window_size) <= WINDOW_MAX);
    for (int m = 0; m < NUM_M; m++) begin
      decode_limit = ENGINES * int'(mode_m(m_sel_e'(m)));
      if (passes[m] == '0) begin
        legal = 1'b0;
      end
      for (int window = WINDOW_MIN; window <= WINDOW_MAX; window++) begin
        decode_load = int'(passes[m]) * ((window - 1) * LINE_BITS);
        if ((BUILD_SD == 0) && (int'(window_size) == window) && (decode_load > decode_limit)) begin
          legal = 1'b0;
        end
      end
    end
    return legal;
  endfunction

  // DECODE
  assign access = i_psel && i_penable && i_rst_n;
  assign write = access && i_pwrite && mapped;
  assign cnt_hit = (i_paddr[APB_ADDR_W-1:CNT_SPAN_W] == ADDR_CNT_BASE[APB_ADDR_W-1:CNT_SPAN_W])
      && (i_paddr[1:0] == 2'b00);
  assign cnt_sel = i_paddr[3+:CNT_SEL_W];

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      write_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign write_bits = i_pwdata & write_mask;

  // READ MUX
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (i_paddr)
      ADDR_ID: read_data = (BUILD_SD != 0) ? ID_SD : ID_HD;
      ADDR_CTRL: read_data[1:0] = ctrl_r;
      ADDR_STATUS: begin
        read_data[1:0] = i_rx_state;
        read_data[3:2] = i_rx_rotation;
        read_data[4] = tx_pending_r;
        read_data[5] = rx_pending_r;
        read_data[6] = i_tx_drain;
        read_data[7] = rx_wait_r;
        read_data[13:8] = i_rx_mode;
        read_data[14] = i_rx_mode_valid;
        read_data[15] = i_prbs_lock;
        read_data[21:16] = i_tx_line_mode;
      end
      ADDR_IRQ_STATUS: read_data[IRQ_NUM-1:0] = irq_status_r;
      ADDR_IRQ_ENABLE: read_data[IRQ_NUM-1:0] = irq_enable_r;
      ADDR_BUILD_ID: read_data = BUILD_ID;
      ADDR_TX_CFG: begin
        read_data[TX_CFG_MODE_LSB+:MODE_W] = tx_shadow_r.mode;
        read_data[TX_CFG_PRBS_EN] = tx_shadow_r.prbs_en;
      end
      ADDR_TX_OH_USER: read_data = tx_shadow_r.oh_user;
      ADDR_TX_COMMIT: read_data[0] = tx_pending_r;
      ADDR_TX_ACTIVE: begin
        read_data[TX_CFG_MODE_LSB+:MODE_W] = tx_active_r.mode;
        read_data[TX_CFG_PRBS_EN] = tx_active_r.prbs_en;
      end
      ADDR_RX_CFG: begin
        read_data[RX_CFG_WINDOW_LSB+:WINDOW_W] = rx_shadow_r.window;
        read_data[RX_CFG_PRBS_CHK_EN] = rx_shadow_r.prbs_check_en;
        read_data[RX_CFG_TOL_LSB+:TOL_W] = rx_shadow_r.tol;
      end
      ADDR_RX_PASSES: read_data[RX_PASSES_W-1:0] = rx_shadow_r.passes;
      ADDR_RX_COMMIT: read_data[0] = rx_pending_r;
      ADDR_RX_ACTIVE: begin
        read_data[RX_CFG_WINDOW_LSB+:WINDOW_W] = rx_active_r.window;
        read_data[RX_CFG_PRBS_CHK_EN] = rx_active_r.prbs_check_en;
        read_data[RX_CFG_TOL_LSB+:TOL_W] = rx_active_r.tol;
      end
      ADDR_RX_PASSES_ACTIVE: read_data[RX_PASSES_W-1:0] = rx_active_r.passes;
      ADDR_RX_OH_USER: read_data = i_rx_oh_user;
      ADDR_RX_OH_STATUS: read_data[15:0] = i_rx_oh_status;
      ADDR_LATENCY: read_data[15:0] = i_latency;
      ADDR_CNT_SNAPSHOT: read_data = '0;
      default: begin
        if (cnt_hit) begin
          read_data = i_paddr[2] ? i_snapshot[cnt_sel][CNT_W-1:APB_DATA_W]
              : i_snapshot[cnt_sel][APB_DATA_W-1:0];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign o_pready  = access;
  assign o_pslverr = access && !mapped;
  assign o_prdata  = (access && !i_pwrite) ? read_data : '0;

  // CONTROL AND INTERRUPT ENABLE
  always_comb begin
    ctrl_nxt = ctrl_r;
    irq_enable_nxt = irq_enable_r;
    if (write && (i_paddr == ADDR_CTRL)) begin
      ctrl_nxt = (ctrl_r & ~write_mask[1:0]) | write_bits[1:0];
    end
    if (write && (i_paddr == ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = (irq_enable_r & ~write_mask[IRQ_NUM-1:0]) | write_bits[IRQ_NUM-1:0];
    end
  end

  // TRANSMIT SHADOW, COMMIT AND APPLY
  // A commit checks the shadow as it stands. The apply checks it again because the shadow
  // can be rewritten while the commit is pending, and an illegal mode must never become
  // active.
  assign tx_shadow_ok = tx_mode_legal(tx_shadow_r.mode);
  assign tx_commit = write && (i_paddr == ADDR_TX_COMMIT) && write_bits[0];
  assign tx_apply = tx_pending_r && (i_tx_apply || ctrl_r[CTRL_TX_SRST]);

  always_comb begin
    tx_shadow_nxt  = tx_shadow_r;
    tx_active_nxt  = tx_active_r;
    tx_pending_nxt = tx_pending_r;

    if (write && (i_paddr == ADDR_TX_CFG)) begin
      tx_shadow_nxt.mode = mode_t'((tx_shadow_r.mode & ~write_mask[TX_CFG_MODE_LSB+:MODE_W])
                                   | write_bits[TX_CFG_MODE_LSB+:MODE_W]);
      if (write_mask[TX_CFG_PRBS_EN]) begin
        tx_shadow_nxt.prbs_en = i_pwdata[TX_CFG_PRBS_EN];
      end
    end
    if (write && (i_paddr == ADDR_TX_OH_USER)) begin
      tx_shadow_nxt.oh_user = (tx_shadow_r.oh_user & ~write_mask) | write_bits;
    end

    if (tx_apply) begin
      tx_pending_nxt = 1'b0;
      if (tx_shadow_ok) begin
        tx_active_nxt = tx_shadow_r;
      end
    end
    if (tx_commit) begin
      tx_pending_nxt = tx_shadow_ok;
    end
  end

  // RECEIVE SHADOW, COMMIT AND APPLY
  // The decoder loads W only at an empty window or a mode switch, so a set with another W waits
  // in rx_waiting_r and becomes active in the cycle the decoder loads it. A set applied while
  // the window is idle is active at once, because no block can enter before the load.
  assign rx_shadow_ok = rx_cfg_legal(rx_shadow_r.window, rx_shadow_r.passes);
  assign rx_commit = write && (i_paddr == ADDR_RX_COMMIT) && write_bits[0];
  assign rx_apply = rx_pending_r && (i_rx_apply || ctrl_r[CTRL_RX_SRST]);
  assign rx_take = rx_wait_r && i_rx_cfg_take;
  assign rx_in_force = rx_take ? rx_waiting_r : rx_active_r;
  assign rx_apply_now = rx_apply && rx_shadow_ok
      && ((BUILD_SD != 0) || i_rx_cfg_idle || (rx_shadow_r.window == rx_in_force.window));
  assign rx_apply_wait = rx_apply && rx_shadow_ok && !rx_apply_now;

  always_comb begin
    rx_shadow_nxt  = rx_shadow_r;
    rx_active_nxt  = rx_in_force;
    rx_pending_nxt = rx_pending_r;
    rx_waiting_nxt = rx_waiting_r;
    rx_wait_nxt    = rx_wait_r && !rx_take;

    if (write && (i_paddr == ADDR_RX_CFG)) begin
      rx_shadow_nxt.window = (rx_shadow_r.window & ~write_mask[RX_CFG_WINDOW_LSB+:WINDOW_W])
          | write_bits[RX_CFG_WINDOW_LSB+:WINDOW_W];
      if (write_mask[RX_CFG_PRBS_CHK_EN]) begin
        rx_shadow_nxt.prbs_check_en = i_pwdata[RX_CFG_PRBS_CHK_EN];
      end
      rx_shadow_nxt.tol = (rx_shadow_r.tol & ~write_mask[RX_CFG_TOL_LSB+:TOL_W])
          | write_bits[RX_CFG_TOL_LSB+:TOL_W];
    end
    if (write && (i_paddr == ADDR_RX_PASSES)) begin
      rx_shadow_nxt.passes = (rx_shadow_r.passes & ~write_mask[RX_PASSES_W-1:0])
          | write_bits[RX_PASSES_W-1:0];
    end

    if (rx_apply) begin
      rx_pending_nxt = 1'b0;
    end
    if (rx_apply_now) begin
      rx_active_nxt = rx_shadow_r;
      rx_wait_nxt   = 1'b0;
    end
    if (rx_apply_wait) begin
      rx_waiting_nxt = rx_shadow_r;
      rx_wait_nxt    = 1'b1;
    end
    if (rx_commit) begin
      rx_pending_nxt = rx_shadow_ok;
    end
  end

  // INTERRUPT STATUS
  // A set wins over a clear of the same bit in the same cycle.
  always_comb begin
    irq_own_set = '0;
    irq_own_set[IRQ_TX_CFG_APPLIED] = tx_apply && tx_shadow_ok;
    irq_own_set[IRQ_TX_CFG_REJECTED] = (tx_apply || tx_commit) && !tx_shadow_ok;
    irq_own_set[IRQ_RX_CFG_APPLIED] = rx_apply_now || rx_take;
    irq_own_set[IRQ_RX_CFG_REJECTED] = (rx_apply || rx_commit) && !rx_shadow_ok;

    irq_clear = '0;
    if (write && (i_paddr == ADDR_IRQ_STATUS)) begin
      irq_clear = write_bits[IRQ_NUM-1:0];
    end

    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_own_set;
    irq_status_nxt[IRQ_NUM-1:IRQ_RX_CFG_REJECTED+1] |= i_irq_set[IRQ_NUM-1:IRQ_RX_CFG_REJECTED+1];
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // REGISTER UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      tx_shadow_r  <= TX_CFG_RESET;
      tx_active_r  <= TX_CFG_RESET;
      tx_pending_r <= 1'b0;
      rx_shadow_r  <= RX_CFG_RESET;
      rx_active_r  <= RX_CFG_RESET;
      rx_pending_r <= 1'b0;
      rx_waiting_r <= RX_CFG_RESET;
      rx_wait_r    <= 1'b0;
    end else begin
      ctrl_r       <= ctrl_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      tx_shadow_r  <= tx_shadow_nxt;
      tx_active_r  <= tx_active_nxt;
      tx_pending_r <= tx_pending_nxt;
      rx_shadow_r  <= rx_shadow_nxt;
      rx_active_r  <= rx_active_nxt;
      rx_pending_r <= rx_pending_nxt;
      rx_waiting_r <= rx_waiting_nxt;
      rx_wait_r    <= rx_wait_nxt;
    end
  end

  // OUTPUTS
  assign o_tx_srst = ctrl_r[CTRL_TX_SRST];
  assign o_rx_srst = ctrl_r[CTRL_RX_SRST];
  assign o_tx_active = tx_active_r;
  assign o_tx_shadow = tx_shadow_r;
  assign o_tx_pending = tx_pending_r;
  assign o_rx_active = rx_active_r;
  assign o_rx_shadow = rx_shadow_r;
  assign o_rx_pending = rx_pending_r;
  assign o_rx_request = rx_wait_r ? rx_waiting_r : rx_active_r;

  // The snapshot is taken in the access cycle, so a read of a counter that follows the
  // write already returns the new snapshot.
  assign o_snapshot = write && (i_paddr == ADDR_CNT_SNAPSHOT) && write_bits[0];

  // ASSERTIONS
  // The formatter is kept off below because it splits $past and $stable calls over lines.
  if (ENGINES >= (1 << ID_ENGINES_W)) begin : g_engines_check
    $error("ENGINES does not fit BUILD_ID.ENGINES");
  end

  // verilog_format: off
`ifndef SYNTHESIS
  apb_enable_after_setup_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable |-> $past(i_psel && !i_penable) || $past(!i_rst_n))
  else $error("APB access phase without a setup phase");

  apb_enable_needs_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel)
  else $error("APB penable without psel");

  apb_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && $past(i_psel && !i_penable)
        |-> $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pwdata) && $stable(i_pstrb))
  else $error("APB request changed between setup and access");

  apb_single_access_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !i_penable)
  else $error("APB penable held after the transfer completed");

  pready_in_access_a :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable && i_rst_n)
  else $error("pready outside an access phase");

  pslverr_in_access_a :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready)
  else $error("pslverr outside an access phase");

  irq_set_own_bits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_irq_set[IRQ_RX_CFG_REJECTED:IRQ_TX_CFG_APPLIED] == '0)
  else $error("datapath set a configuration interrupt bit");

  tx_active_legal_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && tx_active_r != $past(tx_active_r) |-> tx_mode_legal(tx_active_r.mode))
  else $error("illegal transmit mode applied");

  rx_active_legal_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && rx_active_r != $past(rx_active_r)
        |-> rx_cfg_legal(rx_active_r.window, rx_active_r.passes))
  else $error("illegal receive configuration applied");

  rx_active_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && rx_active_r != $past(rx_active_r) |-> $past(rx_apply_now || rx_take))
  else $error("receive active set changed without an apply or a decoder load");

  if (BUILD_SD != 0) begin : g_sd_no_wait
    rx_wait_sd_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rx_wait_r)
    else $error("receive set waiting in the SD build");
  end

  rx_wait_other_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rx_wait_r |-> rx_waiting_r.window != rx_active_r.window
        && rx_cfg_legal(rx_waiting_r.window, rx_waiting_r.passes))
  else $error("waiting receive set keeps the active W or is illegal");

  rx_take_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_cfg_idle |-> i_rx_cfg_take)
  else $error("decoder idle without loading its configuration");
`endif
  // verilog_format: on

endmodule
