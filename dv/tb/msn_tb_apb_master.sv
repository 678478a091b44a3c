// APB requester with read, write and expect tasks.
module msn_tb_apb_master
  import msn_tb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  localparam int READY_TIMEOUT = 32;

  longint transfers = 0;
  bit     busy = 1'b0;
  bit     ending = 1'b0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
  end

  // TRANSFER
  // Call right after a rising edge. The request is driven on falling edges, so the setup phase
  // is the next cycle, and the task returns at the edge that completes the access phase.
  // Nonblocking updates are avoided here because Verilator does not keep their order when a
  // transfer ends and the next one starts on the same edge.
  // The bus is driven by one process below, and the task only hands it the request. Verilator
  // inlines every task call into the test sequence, so a small task keeps that code small.
  bit          request = 1'b0;
  bit          request_write;
  logic [11:0] request_address;
  logic [31:0] request_wdata;
  logic [ 3:0] request_strobe;
  logic [31:0] response_rdata;
  logic        response_error;
  event        response_done;

  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    busy            = 1'b1;
    request_write   = write;
    request_address = address;
    request_wdata   = wdata;
    request_strobe  = strobe;
    request         = 1'b1;
    @(response_done);
    rdata = response_rdata;
    error = response_error;
  endtask

  initial begin
    int waited;
    forever begin
      wait (request);
      @(negedge i_clk);
      o_psel    = 1'b1;
      o_penable = 1'b0;
      o_pwrite  = request_write;
      o_paddr   = request_address;
      o_pwdata  = request_write ? request_wdata : 32'h0;
      o_pstrb   = request_write ? request_strobe : 4'h0;
      @(negedge i_clk);
      o_penable = 1'b1;
      waited    = 0;
      do begin
        @(posedge i_clk);
        waited++;
        if (waited > READY_TIMEOUT)
          $fatal(
              1, "APB %s of 0x%03h: no pready", request_write ? "write" : "read", request_address
          );
      end while (!i_pready);
      response_rdata = i_prdata;
      response_error = i_pslverr;
      request        = 1'b0;
      busy           = 1'b0;
      ending         = 1'b1;
      transfers++;
      ->response_done;
    end
  end

  // back to idle unless the next transfer has started
  always @(negedge i_clk) begin
    if (ending && !busy) begin
      o_psel    = 1'b0;
      o_penable = 1'b0;
      o_pwrite  = 1'b0;
      o_pstrb   = 4'h0;
    end
    ending = 1'b0;
  end

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF, output logic error);
    logic [31:0] unused;
    transfer(1'b1, address, data, strobe, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  // ASSERTIONS
  a_setup_then_access :
  assert property (@(posedge i_clk) o_psel && !o_penable |=> o_psel && o_penable)
  else $fatal(1, "APB setup phase not followed by an access phase");

  logic        waiting = 1'b0;
  logic [48:0] waiting_request;

  always @(posedge i_clk) begin
    waiting         <= o_psel && o_penable && !i_pready;
    waiting_request <= {o_pwrite, o_paddr, o_pwdata, o_pstrb};
  end

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    waiting |-> {o_pwrite, o_paddr, o_pwdata, o_pstrb} == waiting_request)
  else $fatal(1, "APB request changed during a wait state");

endmodule
