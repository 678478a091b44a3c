// Recorder of the SD transmit line and of the client words taken, from a release of i_rst_n on.
module msn_tb_sd_tx_dump
  import msn_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [SD_LINE_SAMPLES-1:0] i_line_data,
    input logic                       i_line_valid,
    input logic                       i_line_ready,
    input logic [       CLIENT_W-1:0] i_tdata,
    input logic                       i_tvalid,
    input logic                       i_tready
);

  // STATE
  longint cycle = 0;  // cycle after the last release of i_rst_n, 1 for the first
  longint line_words = 0;
  longint client_words = 0;
  string  folder;
  string  keys[$];
  int     line_fd = 0;
  int     client_fd = 0;

  function automatic int open(string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "SD transmit dump: cannot open %s", path);
    return fd;
  endfunction

  // RECORDING
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 1;
    end else begin
      if (line_fd != 0 && i_line_valid && i_line_ready) begin
        $fdisplay(line_fd, "%0d %h", cycle, i_line_data);
        line_words++;
      end
      if (client_fd != 0 && i_tvalid && i_tready) begin
        $fdisplay(client_fd, "%0d %h", cycle, i_tdata);
        client_words++;
      end
      cycle <= cycle + 1;
    end
  end

  // CONTROL
  // Opened while i_rst_n is low, so the files hold exactly what moves after the release.
  task automatic start(string subfolder);
    if (i_rst_n) $fatal(1, "SD transmit dump started outside i_rst_n");
    close_files();
    folder = subfolder;
    void'($system({"mkdir -p ", folder}));
    line_fd      = open({folder, "/tx_line_dump.txt"});
    client_fd    = open({folder, "/tx_client_dump.txt"});
    line_words   = 0;
    client_words = 0;
    keys.delete();
  endtask

  task automatic note(string key, string value);
    keys.push_back({key, "=", value});
  endtask

  task automatic close_files();
    if (line_fd != 0) $fclose(line_fd);
    if (client_fd != 0) $fclose(client_fd);
    line_fd   = 0;
    client_fd = 0;
  endtask

  // The end file is written last, so a run that stops early leaves none and the check fails.
  task automatic finish();
    string test;
    int    seed;
    int    fd;
    if (line_fd == 0) $fatal(1, "SD transmit dump finished without being started");
    close_files();
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = open({folder, "/tx_end.txt"});
    $fdisplay(fd, "test=%s", test);
    $fdisplay(fd, "seed=%0d", seed);
    $fdisplay(fd, "line_words=%0d", line_words);
    $fdisplay(fd, "client_words=%0d", client_words);
    foreach (keys[i]) $fdisplay(fd, "%s", keys[i]);
    $fclose(fd);
  endtask

endmodule
