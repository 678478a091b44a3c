// DSP model of the receive line: file playback or a loopback channel.
module msn_tb_rx_driver
  import msn_pkg::*;
  import msn_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic   [HD_LINE_W-1:0] i_tx_data,
    input  logic                   i_tx_valid,
    input  logic                   i_tx_ready,
    input  longint                 i_tx_stream_bits,  // transmit bits moved in this segment
    input  longint                 i_tx_frame_start,  // next transmit frame start in that count
    output logic   [HD_LINE_W-1:0] o_data,
    output logic                   o_valid
);

  localparam int BUFFER_W = 4 * 2048;

  // SETTINGS
  rx_source_e source = RX_IDLE;
  int rotation = 0;  // quarter turns
  real error_rate = 0.0;
  longint slip_cycle = -1;
  int slip_bits = 0;  // positive inserts, negative deletes
  int unsigned gap_percent = 0;  // file playback only

  // CHANNEL STATE
  logic [BUFFER_W-1:0] buffer = '0;
  int buffer_bits = 0;
  int delete_left = 0;
  longint error_distance = 0;
  int restart_offset = -1;  // requested bit offset of the next frame start
  bit restart_done = 1'b0;
  longint restart_frame_bit = 0;  // receive stream position of that frame start

  // FILE STATE
  int file_fd = 0;
  bit file_done = 1'b0;
  longint file_line = 0;

  // STATISTICS
  longint cycle = 0;
  longint delivered_bits = 0;  // since the last channel restart
  longint restart_tx_bits = 0;  // transmit stream position at the restart
  int restart_prepend = 0;
  longint word_edge[$];  // edge at which each receive word is taken
  longint slip_tx_bits = -1;  // transmit stream position of the slip
  longint errors_injected = 0;
  longint words_sent = 0;

  // CONTROL
  function automatic longint word_taken_edge(longint index);
    int position;
    if (index < 0 || index >= longint'(word_edge.size())) return -1;
    position = int'(index);
    return word_edge[position];
  endfunction

  task automatic open_file(string path);
    file_fd = $fopen(path, "r");
    if (file_fd == 0) $fatal(1, "receive driver: cannot open %s", path);
    file_done = 1'b0;
    file_line = 0;
    source    = RX_FILE;
  endtask

  // Flush the channel and place the next transmit frame start at bit offset of a receive word.
  task automatic restart(int offset);
    restart_done   = 1'b0;
    restart_offset = offset;
  endtask

  task automatic append(logic [HD_LINE_W-1:0] word, int bits);
    logic [HD_LINE_W-1:0] mask;
    if (buffer_bits + bits > BUFFER_W) $fatal(1, "receive channel buffer overflow");
    mask = (bits >= HD_LINE_W) ? '1 : (HD_LINE_W'(1) << bits) - HD_LINE_W'(1);
    buffer |= BUFFER_W'(word & mask) << buffer_bits;
    buffer_bits += bits;
  endtask

  task automatic append_random(int bits);
    int left;
    int chunk;
    left = bits;
    while (left > 0) begin
      chunk = (left > HD_LINE_W) ? HD_LINE_W : left;
      append(random_line_word(), chunk);
      left -= chunk;
    end
  endtask

  task automatic take_word(output logic [HD_LINE_W-1:0] word);
    word   = buffer[HD_LINE_W-1:0];
    buffer = buffer >> HD_LINE_W;
    buffer_bits -= HD_LINE_W;
  endtask

  task automatic add_errors(inout logic [HD_LINE_W-1:0] word);
    if (error_rate <= 0.0) return;
    if (error_distance == 0) error_distance = error_gap(error_rate);
    while (error_distance <= LINE_BITS) begin
      word[int'(error_distance)-1] = ~word[int'(error_distance)-1];
      errors_injected++;
      error_distance += error_gap(error_rate);
    end
    error_distance -= LINE_BITS;
  endtask

  task automatic append_moved(logic [HD_LINE_W-1:0] word);
    int skip;
    skip = (delete_left > HD_LINE_W) ? HD_LINE_W : delete_left;
    delete_left -= skip;
    if (skip < HD_LINE_W) append(word >> skip, HD_LINE_W - skip);
  endtask

  // next line that is neither blank nor a comment, empty at the end of the file
  function automatic string read_line();
    string text;
    forever begin
      text = "";
      if ($fgets(text, file_fd) == 0) return "";
      file_line++;
      text = trim_line(text);
      if (text.len() != 0 && text.substr(0, 1) != "//" && text[0] != "#") return text;
    end
  endfunction

  // LOOPBACK CHANNEL AND PLAYER
  always @(posedge i_clk) begin
    logic  [HD_LINE_W-1:0] word;
    bit                    word_valid;
    string                 text;
    int                    prepend;
    cycle++;
    word_valid = 1'b0;
    word       = '0;

    if (source == RX_LOOPBACK) begin
      if (restart_offset >= 0 && i_tx_frame_start >= i_tx_stream_bits) begin
        prepend = int'((longint'(restart_offset) - (i_tx_frame_start - i_tx_stream_bits)) %
                       LINE_BITS);
        if (prepend < 0) prepend += HD_LINE_W;
        buffer         = '0;
        buffer_bits    = 0;
        delete_left    = 0;
        delivered_bits = 0;
        word_edge.delete();
        restart_tx_bits = i_tx_stream_bits;
        restart_prepend = prepend;
        append_random(prepend);
        restart_frame_bit = longint'(prepend) + (i_tx_frame_start - i_tx_stream_bits);
        restart_offset = -1;
        restart_done = 1'b1;
      end
      if (cycle == slip_cycle) begin
        slip_tx_bits = i_tx_stream_bits;
        if (slip_bits > 0) append_random(slip_bits);
        else delete_left = -slip_bits;
      end
      if (i_tx_valid && i_tx_ready && i_rst_n) append_moved(i_tx_data);
      if (buffer_bits >= HD_LINE_W) begin
        take_word(word);
        word       = rotate_word(word, rotation);
        word_valid = 1'b1;
        add_errors(word);
      end
    end else if (source == RX_FILE && !file_done) begin
      if (gap_percent == 0 || $urandom_range(99) >= gap_percent) begin
        text = read_line();
        if (text.len() == 0) begin
          file_done = 1'b1;
          $fclose(file_fd);
        end else begin
          if (text[0] != "-") begin
            if ($sscanf(text, "%h", word) != 1)
              $fatal(1, "receive driver: bad line %0d in playback file", file_line);
            word_valid = 1'b1;
          end
        end
      end
    end

    if (word_valid) begin
      delivered_bits += LINE_BITS;
      words_sent++;
      word_edge.push_back(cycle + 1);
    end
    o_valid <= word_valid;
    o_data  <= word;
  end

endmodule
