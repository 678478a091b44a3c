// Receive egress to the client stream.
module msn_rx_egress
  import msn_pkg::*;
#(
    parameter bit BUILD_SD = 1'b0,
    parameter int FIFO_DEPTH = 256,  // one m = 512 frame of words (202) and the pipeline
    localparam int BIP_ADD_W = 4,
    localparam int STATUS_W = 16,
    localparam int USER_W = 32,
    localparam int LEVEL_W = $clog2(FIFO_DEPTH) + 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_srst,
    input  logic                     i_beat_valid,
    input  logic     [   BEAT_W-1:0] i_beat_data,
    // Index, row and chain start are only needed by the decoder.
    // verilator lint_off UNUSEDSIGNAL
    input  rx_beat_t                 i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     i_beat_hdr_err,
    output logic     [ CLIENT_W-1:0] o_rx_tdata,
    output logic                     o_rx_tvalid,
    output logic                     o_rx_tuser,
    output logic     [ CLIENT_W-1:0] o_payload_word,
    output logic                     o_payload_valid,
    output logic                     o_word_out,
    output logic                     o_block_out,
    output logic     [BIP_ADD_W-1:0] o_bip_err_add,
    output logic     [   USER_W-1:0] o_oh_user,
    output logic     [ STATUS_W-1:0] o_oh_status,
    output logic     [  LEVEL_W-1:0] o_fifo_level
);

  localparam int T_NUM = T_MAX - T_MIN + 1;
  localparam int WORDS = 2;
  localparam int BIP_W = 8;
  localparam int ECHO_MODE_W = 6;

  function automatic int max_beat_info();
    int most;
    mode_t mode;
    if (BUILD_SD)
      return int'(mode_rows_per_beat(MODE_RESET_SD.m_sel) * mode_info_per_row(MODE_RESET_SD));
    most = 0;
    for (int m_index = 0; m_index < NUM_M; m_index++) begin
      for (int t_index = 0; t_index < T_NUM; t_index++) begin
        mode = '{t_sel: t_sel_e'(t_index), m_sel: m_sel_e'(m_index), code: CODE_HD};
        if (int'(mode_rows_per_beat(mode.m_sel) * mode_info_per_row(mode)) > most) begin
          most = int'(mode_rows_per_beat(mode.m_sel) * mode_info_per_row(mode));
        end
      end
    end
    return most;
  endfunction

  localparam int INFO_W = max_beat_info();

  typedef struct packed {
    logic  first;
    logic  last;
    logic  linked;
    logic  uncorrectable;
    logic  hdr_err;
    mode_t mode;
  } beat_side_t;

  typedef struct packed {
    beat_side_t       beat;
    logic [BIP_W-1:0] bip;
  } word_side_t;

  // BLOCK FRAMING
  // Beats are taken from a first beat on, so a reset in mid-block leaves no partial block.
  logic       in_block_r;
  logic       accept;
  beat_side_t input_side;

  always_comb begin
    accept = i_beat_valid && (i_beat.first || in_block_r);
    input_side = '{
        first: i_beat.first,
        last: i_beat.last,
        linked: i_beat.linked,
        uncorrectable: i_beat.uncorrectable,
        hdr_err: i_beat_hdr_err,
        mode: i_beat.mode
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst) in_block_r <= 1'b0;
    else if (accept) in_block_r <= !i_beat.last;
  end

  // DESCRAMBLER
  logic                    info_valid;
  logic       [INFO_W-1:0] info;
  beat_side_t              info_side;

  msn_rx_egress_descramble #(
      .BUILD_SD(BUILD_SD),
      .INFO_W  (INFO_W),
      .side_t  (beat_side_t)
  ) u_descramble (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_valid(accept),
      .i_data (i_beat_data),
      .i_mode (i_beat.mode),
      .i_first(i_beat.first),
      .i_side (input_side),
      .o_valid(info_valid),
      .o_info (info),
      .o_side (info_side)
  );

  // OVERHEAD
  // Reserved overhead bits are not checked on receive.
  // verilator lint_off UNUSEDSIGNAL
  overhead_t               overhead;
  // verilator lint_on UNUSEDSIGNAL
  logic       [SLOT_W-1:0] count_major;
  logic       [SLOT_W-1:0] count;
  word_side_t              word_side;

  always_comb begin
    overhead = overhead_t'(info[OH_W-1:0]);
    count_major = (overhead.count & overhead.count_copy1) | (overhead.count & overhead.count_copy2)
        | (overhead.count_copy1 & overhead.count_copy2);
    count = (int'(count_major) > int'(mode_count_max(info_side.mode))) ? '0 : count_major;
    word_side = '{beat: info_side, bip: overhead.bip8};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_oh_user   <= '0;
      o_oh_status <= '0;
    end else if (info_valid && info_side.first) begin
      o_oh_user <= overhead.user;
      o_oh_status <= {
        overhead.config_echo[ECHO_MODE_W-1:0],
        overhead.remote_uncorrectable,
        overhead.remote_defect,
        count
      };
    end
  end

  // PAYLOAD SLOTS
  logic                                 slots_valid;
  logic       [WORDS-1:0]               word_valid;
  logic       [WORDS-1:0]               word_data;
  logic       [WORDS-1:0][CLIENT_W-1:0] word;
  word_side_t                           slots_side;

  msn_rx_egress_slots #(
      .BUILD_SD(BUILD_SD),
      .INFO_W  (INFO_W),
      .side_t  (word_side_t)
  ) u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_srst      (i_srst),
      .i_valid     (info_valid),
      .i_info      (info),
      .i_mode      (info_side.mode),
      .i_first     (info_side.first),
      .i_count     (count),
      .i_side      (word_side),
      .o_valid     (slots_valid),
      .o_word_valid(word_valid),
      .o_word_data (word_data),
      .o_word      (word),
      .o_side      (slots_side)
  );

  // BIP-8
  msn_rx_egress_bip u_bip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_srst      (i_srst),
      .i_valid     (slots_valid),
      .i_first     (slots_side.beat.first),
      .i_last      (slots_side.beat.last),
      .i_skip      (!slots_side.beat.linked),
      .i_hdr_err   (slots_side.beat.hdr_err),
      .i_bip       (slots_side.bip),
      .i_word_valid(word_valid),
      .i_word      (word),
      .o_err_add   (o_bip_err_add)
  );

  // CLIENT FIFO
  logic                fifo_valid;
  logic [CLIENT_W-1:0] fifo_data;
  logic                fifo_tuser;

  msn_rx_egress_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_srst (i_srst),
      .i_write(word_valid & word_data),
      .i_word (word),
      .i_tuser(slots_side.beat.uncorrectable),
      .o_valid(fifo_valid),
      .o_data (fifo_data),
      .o_tuser(fifo_tuser),
      .o_level(o_fifo_level)
  );

  // CLIENT PORT
  always_comb begin
    o_rx_tvalid = fifo_valid && !i_srst;
    o_rx_tdata = fifo_data;
    o_rx_tuser = fifo_tuser;
    o_payload_valid = o_rx_tvalid;
    o_payload_word = fifo_data;
    o_word_out = o_rx_tvalid;
    o_block_out = info_valid && info_side.first;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_whole_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   i_beat_valid && in_block_r |-> !i_beat.first);

  a_mode_steady_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   accept && !i_beat.first |-> i_beat.mode == info_side.mode);

  // The latency counter takes the payload count from the status in the cycle after
  // o_block_out, so the count must be loaded then and held until the next block.
  a_count_after_block_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   o_block_out |=> o_oh_status[SLOT_W-1:0] == $past(
      count
  ));

  // The disable covers only the cycles in reset, so a check that reads the cycle before also
  // requires that cycle to be out of reset. The formatter is kept off because it splits $past.
  // verilog_format: off
  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst)
                   $past(i_rst_n && !i_srst && !o_block_out) |-> $stable(o_oh_status[SLOT_W-1:0]));
  // verilog_format: on
`endif

endmodule
