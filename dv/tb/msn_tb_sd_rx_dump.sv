// Recorder of the SD receive line, the client words and the LATENCY reads for the model check.
module msn_tb_sd_rx_dump
  import msn_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_rx_held,
    input logic [SD_RX_LINE_W-1:0] i_line_data,
    input logic                    i_line_valid,
    input logic [    CLIENT_W-1:0] i_rx_tdata,
    input logic                    i_rx_tvalid,
    input logic                    i_rx_tuser
);

  // SETTINGS
  bit     enabled = 1'b0;
  string  folder;

  // STATE
  longint cycle = 0;  // cycles since the last release of i_rst_n or CTRL.RX_SRST
  int     releases = 0;
  bit     held = 1'b1;
  bit     reset_tail = 1'b1;
  bit     restarted = 1'b0;  // new files opened, nothing recorded until the hold is seen
  int     line_fd = 0;
  int     client_fd = 0;
  int     end_fd = 0;
  int     latency_fd = 0;

  initial begin
    enabled = bit'($value$plusargs("rx_dump=%s", folder));
    if (!enabled && $test$plusargs("rx_dump")) begin
      enabled = 1'b1;
      if (!$value$plusargs("dump=%s", folder)) folder = ".";
    end
    if (enabled) open_files();
  end

  task automatic open_files();
    string test;
    int    seed;
    void'($system({"mkdir -p ", folder}));
    line_fd    = open({folder, "/rx_line_dump.txt"});
    client_fd  = open({folder, "/rx_client_dump.txt"});
    end_fd     = open({folder, "/rx_end.txt"});
    latency_fd = open({folder, "/latency_reads.txt"});
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $fdisplay(end_fd, "test=%s", test);
    $fdisplay(end_fd, "seed=%0d", seed);
  endtask

  function automatic int open(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "SD receive dump: cannot open %s", path);
    return fd;
  endfunction

  // RECORDING
  // The model takes the line from a release on, so every release is counted and a dump that
  // spans two fails the check. The receiver stays in reset through the first cycle after an
  // i_rst_n release, so recording starts in the second.
  always @(posedge i_clk) begin
    reset_tail <= !i_rst_n;
    if (!i_rst_n || reset_tail || i_rx_held) begin
      cycle     <= 0;
      held      <= 1'b1;
      restarted <= 1'b0;
    end else if (!restarted) begin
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
  // files before it are closed without an end record. The call can come in the time step of the
  // edge that completes the CTRL write, ahead of the hold flag, so recording waits for the flag.
  task automatic restart(string subfolder);
    if (!enabled) return;
    restarted = 1'b1;
    $fclose(line_fd);
    $fclose(client_fd);
    $fclose(end_fd);
    $fclose(latency_fd);
    folder   = {folder, "/", subfolder};
    releases = 0;
    open_files();
  endtask

  // The read is numbered like the dump lines of its edge or one later, which the check allows.
  task automatic latency_read(logic [31:0] value);
    if (latency_fd != 0) $fdisplay(latency_fd, "%0d %0d", cycle, value[LATENCY_W-1:0]);
  endtask

  // END OF TEST
  task automatic mark_snapshot();
    if (end_fd != 0) $fdisplay(end_fd, "snapshot_cycle=%0d", cycle);
  endtask

  task automatic record(string name, longint unsigned value);
    if (end_fd != 0) $fdisplay(end_fd, "%s=%0d", name.tolower(), value);
  endtask

  task automatic close();
    if (!enabled) return;
    $fdisplay(end_fd, "releases=%0d", releases);
    $fdisplay(end_fd, "end_cycle=%0d", cycle);
    $fclose(line_fd);
    $fclose(client_fd);
    $fclose(end_fd);
    $fclose(latency_fd);
    line_fd    = 0;
    client_fd  = 0;
    end_fd     = 0;
    latency_fd = 0;
  endtask

endmodule
