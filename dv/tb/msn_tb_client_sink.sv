// Receive client monitor with an in-order scoreboard.
module msn_tb_client_sink
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [CLIENT_W-1:0] i_rx_tdata,
    input logic                i_rx_tvalid,
    input logic                i_rx_tuser,
    input logic [CLIENT_W-1:0] i_tx_tdata,
    input logic                i_tx_tvalid,
    input logic                i_tx_tready
);

  // SETTINGS
  sink_check_e check = SINK_NONE;
  bit allow_loss = 1'b0;  // loopback across a loss of frame

  // SCOREBOARD
  logic [CLIENT_W-1:0] expected_word[$];
  logic expected_user[$];
  longint received = 0;
  longint compared = 0;
  longint user_words = 0;
  longint skipped = 0;  // expected words lost on the line
  longint arrival[longint];  // edge of each receive word, by its low bits
  longint arrival_order[$];  // edge of each receive word, in the order received
  longint cycle = 0;
  int dump_fd = 0;

  // CONTROL
  function automatic longint arrival_edge(longint index);
    return arrival.exists(index) ? arrival[index] : -1;
  endfunction

  function automatic longint order_edge(longint ordinal);
    return (ordinal < arrival_order.size()) ? arrival_order[ordinal] : -1;
  endfunction

  task automatic open_dump(string path);
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) $fatal(1, "client sink: cannot open %s", path);
  endtask

  task automatic close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endtask

  // counts since the last i_rst_n, as the counters of the block
  task automatic clear_counts();
    received   = 0;
    user_words = 0;
  endtask

  task automatic load_expected(string path);
    int                   fd;
    int                   line;
    int                   user;
    string                text;
    logic  [CLIENT_W-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "client sink: cannot open %s", path);
    line = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line++;
      if (text.len() < 2 || text.substr(0, 1) == "//" || text[0] == "#") continue;
      if ($sscanf(text, "%h %d", word, user) != 2)
        $fatal(1, "client sink: bad line %0d in %s", line, path);
      expected_word.push_back(word);
      expected_user.push_back(user != 0);
    end
    $fclose(fd);
  endtask

  // MONITOR
  always @(posedge i_clk) begin
    logic [CLIENT_W-1:0] word;
    logic                user;
    cycle++;

    if (check == SINK_LOOPBACK && i_tx_tvalid && i_tx_tready && i_rst_n) begin
      expected_word.push_back(i_tx_tdata);
      expected_user.push_back(1'b0);
    end

    if (i_rx_tvalid && i_rst_n) begin
      if (dump_fd != 0) $fdisplay(dump_fd, "%h %0d", i_rx_tdata, i_rx_tuser);
      received++;
      arrival_order.push_back(cycle);
      if (i_rx_tuser) user_words++;
      else arrival[longint'(i_rx_tdata[31:0])] = cycle;
      // After a loss, words of damaged blocks carry tuser and are not compared, and words of
      // skipped frames never arrive. Every other word must still be the next one sent.
      if (check != SINK_NONE && !(allow_loss && i_rx_tuser)) begin
        if (allow_loss) begin
          while (expected_word.size() != 0 && expected_word[0] !== i_rx_tdata) begin
            void'(expected_word.pop_front());
            void'(expected_user.pop_front());
            skipped++;
          end
        end
        if (expected_word.size() == 0)
          $fatal(
              1, "receive word %0d (low bits %h) was not expected", received - 1, i_rx_tdata[31:0]
          );
        word = expected_word.pop_front();
        user = expected_user.pop_front();
        if (i_rx_tdata !== word)
          $fatal(
              1,
              "receive word %0d: low bits %h, expected word with low bits %h",
              received - 1,
              i_rx_tdata[31:0],
              word[31:0]
          );
        if (i_rx_tuser !== user)
          $fatal(1, "receive word %0d: tuser %0d, expected %0d", received - 1, i_rx_tuser, user);
        compared++;
      end
    end
  end

endmodule
