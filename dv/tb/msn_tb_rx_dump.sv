// Recorder of the receive line and client words for the decoder model check.
module msn_tb_rx_dump
  import msn_pkg::*;
#(
    parameter int ENGINES = 64
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_rx_held,
    input logic [HD_LINE_W-1:0] i_line_data,
    input logic                 i_line_valid,
    input logic [ CLIENT_W-1:0] i_rx_tdata,
    input logic                 i_rx_tvalid,
    input logic                 i_rx_tuser
);

  // SETTINGS
  bit     enabled = 1'b0;
  bit     model_only = 1'b0;  // the model is the only check of the receive output
  string  folder;

  // STATE
  longint cycle;  // cycles since the last release of i_rst_n or CTRL.RX_SRST
  int     releases = 0;
  bit     held;
  bit     reset_tail = 1'b1;
  int     line_fd = 0;
  int     client_fd = 0;
  int     end_fd = 0;

  initial begin
    // +rx_dump alone writes into the +dump folder
    enabled = bit'($value$plusargs("rx_dump=%s", folder));
    if (!enabled && $test$plusargs("rx_dump")) begin
      enabled = 1'b1;
      if (!$value$plusargs("dump=%s", folder)) folder = ".";
    end
    model_only = bit'($test$plusargs("rx_model_only"));
    if (model_only && !enabled)
      $fatal(1, "+rx_model_only needs +rx_dump, the model check reads it");
    if (enabled) open_files();
  end

  task automatic open_files();
    string test;
    int    seed;
    void'($system({"mkdir -p ", folder}));
    line_fd   = open({folder, "/rx_line_dump.txt"});
    client_fd = open({folder, "/rx_client_dump.txt"});
    end_fd    = open({folder, "/rx_end.txt"});
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $fdisplay(end_fd, "test=%s", test);
    $fdisplay(end_fd, "seed=%0d", seed);
    $fdisplay(end_fd, "engines=%0d", ENGINES);
  endtask

  function automatic int open(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "receive dump: cannot open %s", path);
    return fd;
  endfunction

  // RECORDING
  // A receive soft reset restarts the receiver like i_rst_n, so the model can only take the line
  // from a release on. Every release is counted, and a dump that spans two fails the check. The
  // receiver stays in reset through the first cycle after an i_rst_n release, so recording starts
  // in the second.
  always @(posedge i_clk) begin
    reset_tail <= !i_rst_n;
    if (!i_rst_n || reset_tail || i_rx_held) begin
      cycle <= 0;
      held  <= 1'b1;
    end else begin
      if (held) releases <= releases + 1;
      if (line_fd != 0 && i_line_valid) $fdisplay(line_fd, "%0d %h", cycle, i_line_data);
      if (client_fd != 0 && i_rx_tvalid)
        $fdisplay(client_fd, "%0d %h %0d", cycle, i_rx_tdata, i_rx_tuser);
      cycle <= cycle + 1;
      held  <= 1'b0;
    end
  end

  // NEW DUMP
  // Called while RX_SRST is held. The dump continues in a subfolder from the release on, and the
  // files before it are closed without an end record.
  task automatic restart(string subfolder);
    if (!enabled) return;
    $fclose(line_fd);
    $fclose(client_fd);
    $fclose(end_fd);
    folder   = {folder, "/", subfolder};
    releases = 0;
    open_files();
  endtask

  // END OF TEST
  task automatic mark_snapshot();
    if (end_fd != 0) $fdisplay(end_fd, "snapshot_cycle=%0d", cycle);
  endtask

  task automatic record(string name, longint unsigned value);
    if (end_fd != 0) $fdisplay(end_fd, "%s=%0d", name.tolower(), value);
  endtask

  task automatic record_text(string name, string value);
    if (end_fd != 0) $fdisplay(end_fd, "%s=%s", name.tolower(), value);
  endtask

  task automatic close();
    if (!enabled) return;
    $fdisplay(end_fd, "releases=%0d", releases);
    $fdisplay(end_fd, "end_cycle=%0d", cycle);
    $fclose(line_fd);
    $fclose(client_fd);
    $fclose(end_fd);
    line_fd   = 0;
    client_fd = 0;
    end_fd    = 0;
  endtask

endmodule
