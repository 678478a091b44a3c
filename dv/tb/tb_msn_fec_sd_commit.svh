// Transmit and receive shadow commits of the SD top under traffic.

// TRANSMIT COMMITS
localparam logic [31:0] TX_CFG_PRBS_SD = TX_CFG_RESET_SD | 32'h1 << 8;

task automatic tx_wait_applied(string what);
  logic   [31:0] irq;
  longint        deadline;
  deadline = now() + frames_to_cycles(2.0);
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_TX_CFG_REJECTED]) $fatal(1, "%s: rejected (IRQ_STATUS 0x%08h)", what, irq);
    if (now() > deadline) $fatal(1, "%s: not applied within two frames", what);
  end while (!irq[IRQ_TX_CFG_APPLIED]);
endtask

task automatic tx_expect_user(int index, logic [31:0] user, string what);
  wait_tx_frames(index + 1);
  if (tx_frames[tx_segment_first+index].user != user)
    $fatal(
        1,
        "%s: transmit frame %0d (mfi %0d) carries 0x%08h, expected 0x%08h",
        what,
        index,
        tx_frames[tx_segment_first+index].mfi,
        tx_frames[tx_segment_first+index].user,
        user
    );
endtask

// Runs a sequence of register writes between two snapshots of CNT_TX_FRAMES, until no frame
// starts between them. Returns the count, which names the first frame to start after the writes.
typedef enum int {
  TX_STEP_TWO_COMMITS,
  TX_STEP_SHADOW_AFTER_COMMIT,
  TX_STEP_INVALID_AT_BOUNDARY
} tx_step_e;

task automatic tx_bracket(tx_step_e step, logic [31:0] first_user, logic [31:0] second_user,
                          logic [31:0] restore_user, output longint unsigned frames);
  longint unsigned after;
  logic [31:0] pending;
  for (int attempt = 0; attempt < 8; attempt++) begin
    wait_cycles($urandom_range(int'(frame_cycles()) / 2, 1));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED | 32'h1 << IRQ_TX_CFG_REJECTED);
    snapshot();
    read_counter(CNT_TX_FRAMES, frames);
    reg_write(REG_TX_OH_USER, first_user);
    reg_write(REG_TX_COMMIT, 32'h1);
    case (step)
      TX_STEP_TWO_COMMITS: begin
        reg_write(REG_TX_OH_USER, second_user);
        reg_write(REG_TX_COMMIT, 32'h1);
      end
      TX_STEP_SHADOW_AFTER_COMMIT: reg_write(REG_TX_OH_USER, second_user);
      default: reg_write(REG_TX_CFG, 32'(MODE_RESET));
    endcase
    reg_read(REG_TX_COMMIT, pending);
    wait_cycles(4);
    snapshot();
    read_counter(CNT_TX_FRAMES, after);
    if (after == frames && pending == 32'h1) return;
    // A frame started inside the bracket. Its outcome is not named, so a known set is applied
    // and the sequence tried again.
    reg_write(REG_TX_CFG, TX_CFG_RESET_SD);
    reg_write(REG_TX_OH_USER, restore_user);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED | 32'h1 << IRQ_TX_CFG_REJECTED);
    reg_write(REG_TX_COMMIT, 32'h1);
    tx_wait_applied("restore after a bracketed frame start");
    wait_cycles(int'(frames_to_cycles(2.0)));
  end
  $fatal(1, "a frame started inside every one of eight commit brackets");
endtask

// TEST: SD_TX_COMMIT_FRAME
// Commits of TX_OH_USER under traffic, each between two snapshots of CNT_TX_FRAMES. When they
// agree, frame N (the count) is the first to start after the commit and must carry the new
// value, and frame N-1 the old one. Then the cases where software and the frame boundary meet:
// two commits before one boundary, a shadow write after the commit, a shadow that has become
// invalid by the boundary, a commit followed at once by TX_SRST, and commits while the
// transmitter is held. The SD transmitter never drains, which the frame tracker checks on every
// frame.
task automatic test_tx_commit_frame();
  localparam int ROUNDS = 12;
  localparam logic [31:0] USER_BASE = 32'h5DC0_0000;
  longint unsigned        frames_before;
  longint unsigned        frames_after;
  longint unsigned        frames;
  logic            [31:0] user;
  logic            [31:0] old_user;
  logic            [31:0] irq;
  logic            [31:0] status;
  int                     old_frame      [$];
  int                     new_frame      [$];
  logic            [31:0] old_value      [$];
  logic            [31:0] new_value      [$];
  int                     bracketed;
  int                     segment_frames;
  longint                 deadline;

  loopback_start();
  wait_tx_frames(3);
  old_user  = 32'h0;
  bracketed = 0;

  for (int round = 0; round < ROUNDS; round++) begin
    wait_cycles($urandom_range(int'(frame_cycles()), 1));
    user = USER_BASE | 32'(round + 1);
    reg_write(REG_TX_OH_USER, user);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED);
    snapshot();
    read_counter(CNT_TX_FRAMES, frames_before);
    reg_write(REG_TX_COMMIT, 32'h1);
    wait_cycles(4);
    snapshot();
    read_counter(CNT_TX_FRAMES, frames_after);
    tx_wait_applied($sformatf("commit %0d", round));
    reg_expect(REG_TX_COMMIT, 32'h0);

    // A commit that lands on the frame inside the bracket must not let the next commit reach
    // frame N, so the next round starts once frame N is counted.
    do begin
      snapshot();
      read_counter(CNT_TX_FRAMES, frames);
    end while (frames <= frames_after);
    if (frames_before != frames_after) bracketed++;
    old_frame.push_back(int'(frames_before) - 1);
    old_value.push_back(old_user);
    new_frame.push_back(int'(frames_after));
    new_value.push_back(user);
    old_user = user;
  end
  foreach (new_frame[i]) begin
    if (old_frame[i] >= 0)
      tx_expect_user(old_frame[i], old_value[i], $sformatf("commit %0d, frame before it", i));
    tx_expect_user(new_frame[i], new_value[i], $sformatf("commit %0d, first frame after it", i));
  end
  $display("sd_tx_commit_frame: %0d commits, %0d with a frame start between the snapshots", ROUNDS,
           bracketed);
  result("commits_bracketing_a_frame_start", $sformatf("%0d", bracketed));

  // two commits before one boundary: one stays pending and the shadow at the boundary applies
  tx_bracket(TX_STEP_TWO_COMMITS, USER_BASE | 32'h100, USER_BASE | 32'h101, old_user, frames);
  tx_wait_applied("two commits");
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED);
  wait_cycles(int'(frames_to_cycles(1.5)));
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_TX_CFG_APPLIED);
  reg_expect(REG_TX_COMMIT, 32'h0);
  tx_expect_user(int'(frames), USER_BASE | 32'h101, "two commits");
  tx_expect_user(int'(frames) + 1, USER_BASE | 32'h101, "two commits, next frame");

  // a shadow write while the commit is pending reaches the frame
  tx_bracket(TX_STEP_SHADOW_AFTER_COMMIT, USER_BASE | 32'h200, USER_BASE | 32'h201,
             USER_BASE | 32'h101, frames);
  tx_wait_applied("shadow after commit");
  tx_expect_user(int'(frames), USER_BASE | 32'h201, "shadow after commit");

  // an HD mode written while the commit is pending is rejected at the boundary
  tx_bracket(TX_STEP_INVALID_AT_BOUNDARY, USER_BASE | 32'h300, USER_BASE | 32'h300,
             USER_BASE | 32'h201, frames);
  deadline_wait_rejected();
  reg_read(REG_IRQ_STATUS, irq);
  if (irq[IRQ_TX_CFG_APPLIED]) $fatal(1, "invalid shadow at the boundary: IRQ_STATUS 0x%08h", irq);
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_expect(REG_TX_ACTIVE, TX_CFG_RESET_SD);
  reg_write(REG_TX_CFG, TX_CFG_RESET_SD);
  tx_expect_user(int'(frames), USER_BASE | 32'h201, "invalid shadow at the boundary");
  tx_expect_user(int'(frames) + 1, USER_BASE | 32'h201, "invalid shadow, next frame");
  $display(
      "sd_tx_commit_frame: two commits, a late shadow write and an invalid shadow at one boundary");

  // TX_SRST written right after a commit applies it in the cycle after the CTRL write. The
  // receiver loses the stream from here, so the words are left to the model.
  sink.check      = SINK_NONE;
  sink.allow_loss = 1'b1;
  reg_write(REG_TX_CFG, TX_CFG_PRBS_SD);
  reg_write(REG_TX_OH_USER, USER_BASE | 32'h400);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  reg_write(REG_TX_COMMIT, 32'h1);
  reg_write(REG_CTRL, ctrl_value | 32'h1);
  reg_read(REG_TX_ACTIVE, status);
  if (status != TX_CFG_PRBS_SD)
    $fatal(1, "TX_ACTIVE 0x%08h right after TX_SRST with a commit pending", status);
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_TX_CFG_APPLIED, 32'h1 << IRQ_TX_CFG_APPLIED);

  // held: every commit applies in the cycle after its write
  reg_write(REG_TX_CFG, TX_CFG_RESET_SD);
  reg_write(REG_TX_COMMIT, 32'h1);
  reg_read(REG_TX_ACTIVE, status);
  if (status != TX_CFG_RESET_SD)
    $fatal(1, "TX_ACTIVE 0x%08h right after a commit in TX_SRST", status);
  reg_write(REG_TX_OH_USER, USER_BASE | 32'h500);
  reg_write(REG_TX_COMMIT, 32'h1);
  reg_expect(REG_TX_COMMIT, 32'h0);
  reg_write(REG_TX_OH_USER, USER_BASE | 32'h501);
  wait_cycles(int'(frame_cycles()));
  reg_write(REG_CTRL, ctrl_value & ~32'h1);
  deadline = now() + frames_to_cycles(10.0);
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (now() > deadline) $fatal(1, "receiver kept the old framing after TX_SRST");
  end while (!irq[IRQ_LOF]);
  segment_frames = 4;
  wait_tx_frames(segment_frames);
  for (int i = 0; i < segment_frames; i++) begin
    if (tx_frames[tx_segment_first+i].user != (USER_BASE | 32'h500) ||
        tx_frames[tx_segment_first+i].prbs)
      $fatal(
          1,
          "frame %0d after TX_SRST: user 0x%08h, PRBS %0d",
          i,
          tx_frames[tx_segment_first+i].user,
          tx_frames[tx_segment_first+i].prbs
      );
  end
  wait_rx_sync(frames_to_cycles(16.0) + 2000);
  run_frames(6.0);
  loopback_finish();
  result("tx_segments", $sformatf("%0d", tx_segment + 1));
endtask

task automatic deadline_wait_rejected();
  logic   [31:0] irq;
  longint        deadline;
  deadline = now() + frames_to_cycles(2.0);
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (now() > deadline)
      $fatal(1, "invalid shadow at the boundary: not rejected within two frames");
  end while (!irq[IRQ_TX_CFG_REJECTED]);
endtask

// RECEIVE COMMITS
// The SD receiver uses RX_CFG.TOL and PRBS_CHK_EN. A TOL change is seen at the first word it
// judges, because four errors in an alignment word make it bad under a tolerance of 2 and not
// under 6. Each applied TOL goes to the receive dump with the frame at whose start it applies, so
// the model follows the same tolerances.
localparam int RX_TOL_STRICT = 2;
localparam int RX_TOL_LOOSE = 6;
localparam int RX_ALIGN_ERRORS = 4;

longint rx_dump_base = 0;  // line position of the first sample of the receive dump
int rx_tol_changes = 0;

function automatic logic [31:0] rx_cfg_tol(logic [31:0] cfg, int tol);
  logic [31:0] value;
  value        = cfg;
  value[15:12] = 4'(tol);
  return value;
endfunction

// The commit completes in the middle of frame - 1, so the set applies at the start of frame.
task automatic rx_commit_mid_frame(logic [31:0] cfg, longint frame, string what);
  logic   [31:0] old_active;
  logic   [31:0] irq;
  longint        edge_before;
  longint        start;
  longint        commit_edge;
  longint        deadline;
  reg_read(REG_RX_ACTIVE, old_active);
  rx_frame_edge(frame - 1, edge_before);
  while (now() < edge_before + longint'(frame_cycles() / 2.0) - 12) @(posedge i_clk);
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_RX_COMMIT, 32'h1);
  commit_edge = now();
  reg_expect(REG_STATUS, 32'h1 << STATUS_RX_COMMIT_PENDING,
             32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
  reg_expect(REG_RX_COMMIT, 32'h1);
  reg_expect(REG_RX_ACTIVE, old_active);
  if (line.sample_edge(rx_frame_sample(frame)) >= 0)
    $fatal(1, "%s: frame %0d started before the pending checks ended", what, frame);

  rx_frame_edge(frame, start);
  deadline = start + frames_to_cycles(1.0) - 8;
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_RX_CFG_REJECTED]) $fatal(1, "%s: rejected (IRQ_STATUS 0x%08h)", what, irq);
    if (now() > deadline)
      $fatal(1, "%s: not applied before the frame after frame %0d", what, frame);
  end while (!irq[IRQ_RX_CFG_APPLIED]);
  reg_expect(REG_RX_ACTIVE, cfg);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);
  reg_expect(REG_RX_COMMIT, 32'h0);
  if (cfg[15:12] != old_active[15:12]) begin
    rx_dump.record($sformatf("tol_change%0d_sample", rx_tol_changes), 64'(rx_frame_sample(frame
                   ) - rx_dump_base));
    rx_dump.record($sformatf("tol_change%0d_tol", rx_tol_changes), 64'(cfg[15:12]));
    rx_tol_changes++;
  end
  $display("%s: %s committed at edge %0d, frame %0d starts at edge %0d", test_name, what,
           commit_edge, frame, start);
endtask

// Nothing is pending after a rejection, and the active set stays over the next two frames.
task automatic rx_commit_rejected(logic [31:0] cfg, logic [31:0] passes, string what);
  logic [31:0] active;
  logic [31:0] active_passes;
  logic [31:0] irq;
  reg_read(REG_RX_ACTIVE, active);
  reg_read(REG_RX_PASSES_ACTIVE, active_passes);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_PASSES, passes);
  reg_write(REG_RX_COMMIT, 32'h1);
  wait_cycles(2);
  reg_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_RX_CFG_REJECTED] || irq[IRQ_RX_CFG_APPLIED])
    $fatal(1, "%s: IRQ_STATUS 0x%08h, expected rejected", what, irq);
  reg_expect(REG_RX_COMMIT, 32'h0);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING);
  wait_cycles(int'(frames_to_cycles(2.0)));
  reg_expect(REG_RX_ACTIVE, active);
  reg_expect(REG_RX_PASSES_ACTIVE, active_passes);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_RX_CFG_APPLIED);
  reg_write(REG_RX_CFG, active);
  reg_write(REG_RX_PASSES, active_passes);
  $display("%s: %s rejected", test_name, what);
endtask

// A commit in the middle of frame - 1 and a shadow write after it. The shadow at the start of
// frame is applied, or rejected there when it is out of range.
task automatic rx_commit_then_shadow(logic [31:0] committed, logic [31:0] shadow, longint frame,
                                     bit valid);
  logic   [31:0] old_active;
  logic   [31:0] irq;
  longint        edge_before;
  longint        start;
  reg_read(REG_RX_ACTIVE, old_active);
  rx_frame_edge(frame - 1, edge_before);
  while (now() < edge_before + longint'(frame_cycles() / 2.0) - 12) @(posedge i_clk);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  reg_write(REG_RX_CFG, committed);
  reg_write(REG_RX_COMMIT, 32'h1);
  reg_write(REG_RX_CFG, shadow);
  reg_expect(REG_RX_COMMIT, 32'h1);
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1 << IRQ_RX_CFG_APPLIED | 32'h1 << IRQ_RX_CFG_REJECTED);
  if (line.sample_edge(rx_frame_sample(frame)) >= 0)
    $fatal(1, "frame %0d started before the shadow write", frame);
  rx_frame_edge(frame, start);
  wait_cycles(int'(frame_cycles() / 2.0));
  reg_read(REG_IRQ_STATUS, irq);
  reg_expect(REG_RX_COMMIT, 32'h0);
  if (valid) begin
    if (!irq[IRQ_RX_CFG_APPLIED] || irq[IRQ_RX_CFG_REJECTED])
      $fatal(1, "shadow 0x%08h after the commit: IRQ_STATUS 0x%08h", shadow, irq);
    reg_expect(REG_RX_ACTIVE, shadow);
  end else begin
    if (irq[IRQ_RX_CFG_APPLIED] || !irq[IRQ_RX_CFG_REJECTED])
      $fatal(1, "shadow 0x%08h out of range by the boundary: IRQ_STATUS 0x%08h", shadow, irq);
    reg_expect(REG_RX_ACTIVE, old_active);
  end
  $display("%s: commit of 0x%08h, shadow 0x%08h before frame %0d at edge %0d: %s", test_name,
           committed, shadow, frame, start, valid ? "shadow applied" : "rejected");
endtask

// Line position of the first word taken at or after an edge.
function automatic longint rx_position_at(longint edge_number);
  for (int i = 0; i < line.word_edge.size(); i++)
  if (line.word_edge[i] >= edge_number) return longint'(i) * WORD_SAMPLES;
  return longint'(line.word_edge.size()) * WORD_SAMPLES;
endfunction

// TEST: SD_RX_CFG_TRAFFIC
// Receive sets under traffic. A commit followed at once by RX_SRST applies in the cycle after
// the CTRL write, and a commit in the hold in the cycle after its own write. The dump then
// restarts at the release. Sets out of the ranges of the configuration limit are rejected. A
// tolerance change committed in the middle of frame f - 1 applies at the start of frame f and
// first judges the alignment word of frame f + 1. Four errors in frames f to f + 4 keep sync when
// TOL drops to 2 at f. A shadow write after the commit reaches the boundary, and a shadow out of
// range by the boundary is rejected there. Then errors in f - 3 to f + 1 keep sync when TOL rises
// back to 6 at f, and errors in f + 1 to f + 5 lose it when TOL drops to 2 at f.
task automatic test_rx_cfg_traffic();
  logic            [31:0] cfg;
  logic            [31:0] cfg_strict;
  logic            [31:0] status;
  logic            [31:0] irq;
  longint unsigned        value;
  longint unsigned        losses;
  longint                 frame;
  longint                 start;
  longint                 deadline;
  longint                 release_edge;

  loopback_start();
  sink.allow_loss = 1'b1;
  run_frames(4.0);

  // commit then RX_SRST at once
  cfg = rx_cfg_tol(RX_CFG_RESET, 5);
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_COMMIT, 32'h1);
  reg_write(REG_CTRL, ctrl_value | 32'h2);
  reg_read(REG_RX_ACTIVE, status);
  if (status != cfg)
    $fatal(1, "RX_ACTIVE 0x%08h right after RX_SRST with a commit pending", status);
  reg_expect(REG_RX_COMMIT, 32'h0);

  // commits in the hold
  cfg = RX_CFG_RESET;
  cfg[3:0] = 4'd8;
  reg_write(REG_RX_CFG, cfg);
  reg_write(REG_RX_PASSES, 32'h0001_1111);
  reg_write(REG_RX_COMMIT, 32'h1);
  reg_read(REG_RX_ACTIVE, status);
  if (status != cfg) $fatal(1, "RX_ACTIVE 0x%08h right after a commit in RX_SRST", status);
  reg_expect(REG_RX_PASSES_ACTIVE, 32'h0001_1111);
  reg_expect(REG_STATUS, 32'h0, 32'h1 << STATUS_RX_COMMIT_PENDING | 32'h1 << STATUS_RX_CFG_WAIT);

  rx_dump.restart("after_srst");
  snapshot();
  for (cnt_index_e index = index.first();; index = index.next()) begin
    read_counter(index, value);
    counter_base[index] = value;
    if (index == index.last()) break;
  end
  reg_write(REG_CTRL, ctrl_value & ~32'h2);
  release_edge = now();
  rx_dump.record("tol_initial", 64'(RX_TOL_LOOSE));
  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  rx_dump_base = rx_position_at(release_edge + 1);

  // out of range
  rx_commit_rejected({cfg[31:4], 4'd4}, 32'h0001_1111, "W = 4");
  rx_commit_rejected({cfg[31:4], 4'd9}, 32'h0001_1111, "W = 9");
  rx_commit_rejected(cfg, 32'h0001_1011, "no pass at m = 384");

  // TOL drops to 2 at frame f, errors in f to f + 4
  snapshot();
  read_counter(CNT_LOF, losses);
  cfg_strict = rx_cfg_tol(cfg, RX_TOL_STRICT);
  frame = rx_next_frame() + 2;
  for (int i = 0; i <= 4; i++) flip_alignment(frame + longint'(i), RX_ALIGN_ERRORS);
  rx_commit_mid_frame(cfg_strict, frame, "TOL 2");
  run_frames(6.0);
  snapshot();
  expect_counter(CNT_LOF, losses);

  // shadow write after the commit, then a shadow out of range by the boundary
  rx_commit_then_shadow({cfg_strict[31:4], 4'd5}, {cfg_strict[31:4], 4'd6}, rx_next_frame() + 1,
                        1'b1);
  rx_commit_then_shadow({cfg_strict[31:4], 4'd7}, {cfg_strict[31:4], 4'd4}, rx_next_frame() + 1,
                        1'b0);
  // TOL back to 6 at frame f, errors in f - 3 to f + 1
  frame = rx_next_frame() + 4;
  for (int i = -3; i <= 1; i++) flip_alignment(frame + longint'(i), RX_ALIGN_ERRORS);
  rx_commit_mid_frame(cfg, frame, "TOL 6");
  run_frames(4.0);
  snapshot();
  expect_counter(CNT_LOF, losses);

  // TOL 2 at frame f, errors in f + 1 to f + 5: loss at the fifth
  frame = rx_next_frame() + 2;
  for (int i = 1; i <= 5; i++) flip_alignment(frame + longint'(i), RX_ALIGN_ERRORS);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_LOF);
  rx_commit_mid_frame(cfg_strict, frame, "TOL 2 before five bad words");
  rx_frame_edge(frame + 5, start);
  deadline = start + frames_to_cycles(1.0);
  do begin
    reg_read(REG_IRQ_STATUS, irq);
    if (now() > deadline) $fatal(1, "no loss of frame at the fifth bad alignment word");
  end while (!irq[IRQ_LOF]);
  snapshot();
  expect_counter(CNT_LOF, losses + 1);
  wait_rx_sync(frames_to_cycles(6.0) + 2000);
  frame = rx_next_frame() + 1;
  rx_commit_mid_frame(cfg, frame, "TOL 6 after the relock");

  result("rx_tol_changes", $sformatf("%0d", rx_tol_changes));
  run_frames(4.0);
  loopback_finish();
endtask

// TEST: SD_TX_COMMIT_EDGE
// Transmit commits and shadow writes at the frame boundary, on a line at full rate where five
// frames take exactly 513 cycles. F is the cycle in which CNT_TX_FRAMES counts a frame, found by
// snapshots, and the boundary of that frame is F - 1. An APB access completing at edge e is in
// the cycle that edge ends, so a commit completing at F - 2 or earlier reaches the frame, and
// one completing at F - 1 or later reaches the next frame.
localparam int EDGE_STRIDE_FRAMES = 5;
localparam int EDGE_STRIDE_CYCLES = 513;
localparam int EDGE_SEARCH_CYCLES = 104;  // longer than a frame
localparam int EDGE_COMMIT_LEAD = 2;  // a commit must complete this many cycles before F

longint edge_anchor;
longint unsigned edge_base_count;

// snapshot whose access phase completes at the given edge, and CNT_TX_FRAMES from it
task automatic tx_snapshot_at(longint target, output longint unsigned frames);
  while (now() < target - 2) @(posedge i_clk);
  if (now() != target - 2) $fatal(1, "snapshot for edge %0d missed its start", target);
  snapshot();
  read_counter(CNT_TX_FRAMES, frames);
endtask

task automatic tx_write_at(longint target, logic [11:0] address, logic [31:0] data);
  while (now() < target - 2) @(posedge i_clk);
  if (now() != target - 2)
    $fatal(1, "write of 0x%03h for edge %0d missed its start", address, target);
  reg_write(address, data);
  if (now() != target) $fatal(1, "write completed at edge %0d, expected %0d", now(), target);
endtask

task automatic tx_edge_expect(int index, logic [31:0] user, string what);
  wait_tx_frames(index + 1);
  if (tx_frames[tx_segment_first+index].user != user)
    $fatal(
        1,
        "%s: frame %0d (mfi %0d) carries 0x%08h, expected 0x%08h",
        what,
        index,
        tx_frames[tx_segment_first+index].mfi,
        tx_frames[tx_segment_first+index].user,
        user
    );
endtask

task automatic test_tx_commit_edge();
  localparam logic [31:0] USER_BASE = 32'hED6E_0000;
  longint unsigned        frames;
  longint                 boundary;  // F of a frame, every EDGE_STRIDE_CYCLES
  longint                 count_edge;
  int                     low;
  int                     high;
  int                     middle;
  int                     stride;
  int                     index;
  logic            [31:0] user;
  logic            [31:0] old_user;
  logic            [31:0] status;

  line.loopback = 1'b0;
  line.set_pace(1, 1);
  line.hold     = 1'b0;
  client.enable = 1'b1;
  wait_tx_frames(8);

  // boundary search
  stride = 0;
  @(posedge i_clk);
  edge_anchor = now() + 2;
  snapshot();
  if (now() != edge_anchor)
    $fatal(1, "snapshot completed at edge %0d, expected %0d", now(), edge_anchor);
  read_counter(CNT_TX_FRAMES, edge_base_count);
  low  = 0;
  high = EDGE_SEARCH_CYCLES;
  while (high - low > 1) begin
    middle = (low + high) / 2;
    stride++;
    tx_snapshot_at(edge_anchor + longint'(stride * EDGE_STRIDE_CYCLES) + longint'(middle), frames);
    if (frames == edge_base_count + longint'(stride * EDGE_STRIDE_FRAMES)) low = middle;
    else if (frames > edge_base_count + longint'(stride * EDGE_STRIDE_FRAMES)) high = middle;
    else $fatal(1, "CNT_TX_FRAMES %0d at offset %0d of stride %0d", frames, middle, stride);
  end
  boundary = edge_anchor + longint'(low);

  // the count moves in the cycle after F and not before, every stride
  stride++;
  tx_snapshot_at(boundary + longint'(stride * EDGE_STRIDE_CYCLES), frames);
  if (frames != edge_base_count + longint'(stride * EDGE_STRIDE_FRAMES))
    $fatal(1, "CNT_TX_FRAMES %0d at F of stride %0d", frames, stride);
  stride++;
  tx_snapshot_at(boundary + longint'(stride * EDGE_STRIDE_CYCLES + 1), frames);
  if (frames != edge_base_count + longint'(stride * EDGE_STRIDE_FRAMES + 1))
    $fatal(1, "CNT_TX_FRAMES %0d one cycle after F of stride %0d", frames, stride);
  $display("sd_tx_commit_edge: F at edge %0d, then every %0d cycles", boundary, EDGE_STRIDE_CYCLES);
  result("tx_count_edge", $sformatf("%0d", boundary));

  // commits from three cycles before F to F
  old_user = 32'h0;
  for (int offset = -3; offset <= 0; offset++) begin
    stride += 2;
    user = USER_BASE | 32'(offset + 4);
    reg_write(REG_TX_OH_USER, user);
    count_edge = boundary + longint'(stride * EDGE_STRIDE_CYCLES);
    tx_write_at(count_edge + longint'(offset), REG_TX_COMMIT, 32'h1);
    index = int'(edge_base_count) + stride * EDGE_STRIDE_FRAMES;
    if (offset <= -EDGE_COMMIT_LEAD) begin
      tx_edge_expect(index - 1, old_user, $sformatf("commit at F%0d, frame before", offset));
      tx_edge_expect(index, user, $sformatf("commit at F%0d", offset));
    end else begin
      tx_edge_expect(index, old_user, $sformatf("commit at F%0d", offset));
      tx_edge_expect(index + 1, user, $sformatf("commit at F%0d, next frame", offset));
    end
    old_user = user;
  end

  // a second commit in the boundary cycle stays pending, so a later shadow reaches the next frame
  stride += 2;
  count_edge = boundary + longint'(stride * EDGE_STRIDE_CYCLES);
  index = int'(edge_base_count) + stride * EDGE_STRIDE_FRAMES;
  user = USER_BASE | 32'h200;
  tx_write_at(count_edge - 60, REG_TX_OH_USER, user);
  tx_write_at(count_edge - 40, REG_TX_COMMIT, 32'h1);
  tx_write_at(count_edge - 1, REG_TX_COMMIT, 32'h1);
  tx_write_at(count_edge + 20, REG_TX_OH_USER, user | 32'h1);
  reg_read(REG_TX_COMMIT, status);
  if (status != 32'h1) $fatal(1, "TX_COMMIT 0x%08h after a commit in the boundary cycle", status);
  tx_edge_expect(index, user, "first commit before F, second at F-1");
  tx_edge_expect(index + 1, user | 32'h1, "second commit at F-1, next frame");
  reg_expect(REG_TX_COMMIT, 32'h0);
  // a shadow write with a commit pending, at F - 1 and at F - 2
  for (int offset = -1; offset >= -2; offset--) begin
    stride += 2;
    count_edge = boundary + longint'(stride * EDGE_STRIDE_CYCLES);
    index = int'(edge_base_count) + stride * EDGE_STRIDE_FRAMES;
    user = USER_BASE | 32'h100 | 32'(offset + 4);
    tx_write_at(count_edge - 60, REG_TX_OH_USER, user);
    tx_write_at(count_edge - 40, REG_TX_COMMIT, 32'h1);
    tx_write_at(count_edge + longint'(offset), REG_TX_OH_USER, user | 32'h10);
    if (offset <= -EDGE_COMMIT_LEAD) begin
      tx_edge_expect(index, user | 32'h10, $sformatf("shadow write at F%0d", offset));
      old_user = user | 32'h10;
    end else begin
      tx_edge_expect(index, user, $sformatf("shadow write at F%0d", offset));
      tx_edge_expect(index + 1, user, $sformatf("shadow write at F%0d, next frame", offset));
      reg_expect(REG_TX_COMMIT, 32'h0);
      reg_expect(REG_TX_OH_USER, user | 32'h10);
      old_user = user;
    end
  end

  result("tx_commit_lead", $sformatf("%0d", EDGE_COMMIT_LEAD));
  client.enable = 1'b0;
  line.set_pace(pace_step, pace_period);
endtask

// TEST: SD_RX_PRBS_COMMIT
// PRBS_CHK_EN switched through the receive shadow set under PRBS31 traffic on a noiseless line.
// Weight-36 product codewords on the line reach the checker as 36 payload bit errors per block.
// They are counted while the checker is on and not while it is off, and every change of the
// active bit is recorded for the model with the client words on either side of the apply. The
// apply lands at a receive frame boundary, not at a fixed client word, so the errored blocks are
// kept frames away from every change and the model checks that the count does not depend on
// where in that range the change fell.
localparam int PRBS_COMMIT_BLOCKS = 2;  // blocks with a codeword in each phase
localparam int PRBS_APPLY_MARGIN = 8;  // client words past the apply seen on the bus
localparam real PRBS_DELIVER_FRAMES = 6.0;  // past the output of a block

int prbs_changes = 0;

// errored blocks far enough ahead that their words reach the client after a commit made now
task automatic prbs_flip_ahead(int blocks, output longint first);
  first = rx_next_frame() + 1;
  for (int i = 0; i < blocks; i++) flip_codeword(first + longint'(i));
endtask

task automatic prbs_record_change(bit on, longint first_word);
  rx_dump.record($sformatf("prbs_change%0d_on", prbs_changes), 64'(on));
  rx_dump.record($sformatf("prbs_change%0d_first", prbs_changes), 64'(first_word));
  rx_dump.record($sformatf("prbs_change%0d_last", prbs_changes),
                 64'(sink.received + PRBS_APPLY_MARGIN));
  prbs_changes++;
endtask

// STATUS.PRBS_LOCK read about every 8 cycles for a number of cycles must stay set
task automatic prbs_lock_holds(longint cycles, string what);
  logic   [31:0] status;
  longint        stop;
  stop = now() + cycles;
  while (now() < stop) begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_PRBS_LOCK]) $fatal(1, "%s: STATUS 0x%08h, PRBS_LOCK cleared", what, status);
    wait_cycles(4);
  end
endtask

task automatic test_rx_prbs_commit();
  logic            [31:0] cfg_on;
  logic            [31:0] cfg_off;
  logic            [31:0] status;
  logic            [31:0] irq;
  longint                 first;
  longint                 words;
  longint                 expected;
  longint unsigned        count;

  prbs_start();
  prbs_wait_lock(frames_to_cycles(12.0));
  cfg_on  = RX_CFG_RESET | 32'h1 << RX_CFG_PRBS_CHK;
  cfg_off = RX_CFG_RESET;
  reg_write(REG_IRQ_STATUS, IRQ_MASK);

  // on: every error is counted
  prbs_flip_ahead(PRBS_COMMIT_BLOCKS, first);
  run_frames(real'(PRBS_COMMIT_BLOCKS) + PRBS_DELIVER_FRAMES);
  expected = longint'(PRBS_COMMIT_BLOCKS * CODEWORD_WEIGHT);
  prbs_expect_count("checker on", expected);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PRBS_ERROR,
             32'h1 << IRQ_PRBS_ERROR | 32'h1 << IRQ_PRBS_LOSS);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);

  // a commit that keeps PRBS_CHK_EN set changes nothing
  rx_commit_mid_frame(cfg_on, rx_next_frame() + 1, "PRBS_CHK_EN kept");
  prbs_lock_holds(frames_to_cycles(2.0), "commit keeping PRBS_CHK_EN");

  // off then on again in the shadow before the boundary: the set applied keeps the checker on
  rx_commit_then_shadow(cfg_off, cfg_on, rx_next_frame() + 1, 1'b1);
  prbs_lock_holds(frames_to_cycles(2.0), "shadow back on before the boundary");

  // off: the lock clears without PRBS_LOSS, and errors are not counted
  words = sink.received;
  rx_commit_mid_frame(cfg_off, rx_next_frame() + 1, "PRBS_CHK_EN off");
  prbs_record_change(1'b0, words);
  prbs_ref_on = 1'b0;
  wait_cycles(16);
  reg_read(REG_STATUS, status);
  reg_read(REG_IRQ_STATUS, irq);
  if (status[STATUS_PRBS_LOCK] || irq[IRQ_PRBS_LOSS] || irq[IRQ_PRBS_ERROR])
    $fatal(1, "checker off: STATUS 0x%08h, IRQ_STATUS 0x%08h", status, irq);
  prbs_flip_ahead(PRBS_COMMIT_BLOCKS, first);
  run_frames(real'(PRBS_COMMIT_BLOCKS) + PRBS_DELIVER_FRAMES);
  prbs_expect_count("checker off", expected);
  reg_read(REG_STATUS, status);
  reg_read(REG_IRQ_STATUS, irq);
  if (status[STATUS_PRBS_LOCK] || irq[IRQ_PRBS_LOSS] || irq[IRQ_PRBS_ERROR])
    $fatal(1, "errors with the checker off: STATUS 0x%08h, IRQ_STATUS 0x%08h", status, irq);

  // on again: a load word, lock, and the errors after it counted
  words = sink.received;
  rx_commit_mid_frame(cfg_on, rx_next_frame() + 1, "PRBS_CHK_EN on");
  prbs_record_change(1'b1, words);
  prbs_ref_loaded = 1'b0;
  prbs_ref_lock   = 1'b0;
  prbs_ref_run    = 0;
  prbs_ref_clean  = 0;
  prbs_ref_on     = 1'b1;
  prbs_wait_lock(frames_to_cycles(2.0));
  prbs_flip_ahead(PRBS_COMMIT_BLOCKS, first);
  run_frames(real'(PRBS_COMMIT_BLOCKS) + PRBS_DELIVER_FRAMES);
  expected += longint'(PRBS_COMMIT_BLOCKS * CODEWORD_WEIGHT);
  prbs_expect_count("checker on again", expected);
  reg_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_PRBS_ERROR] || irq[IRQ_PRBS_LOSS])
    $fatal(1, "errors with the checker on again: IRQ_STATUS 0x%08h", irq);
  reg_expect(REG_STATUS, 32'h1 << STATUS_PRBS_LOCK, 32'h1 << STATUS_PRBS_LOCK);

  // off and on in consecutive frames
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  words = sink.received;
  rx_commit_mid_frame(cfg_off, rx_next_frame() + 1, "PRBS_CHK_EN off for one frame");
  prbs_record_change(1'b0, words);
  prbs_ref_on = 1'b0;
  words = sink.received;
  rx_commit_mid_frame(cfg_on, rx_next_frame() + 1, "PRBS_CHK_EN on after one frame");
  prbs_record_change(1'b1, words);
  prbs_ref_loaded = 1'b0;
  prbs_ref_lock   = 1'b0;
  prbs_ref_run    = 0;
  prbs_ref_clean  = 0;
  prbs_ref_on     = 1'b1;
  prbs_wait_lock(frames_to_cycles(2.0));
  run_frames(4.0);
  prbs_expect_count("one frame off", expected);
  if (line.flips_done != longint'(3 * PRBS_COMMIT_BLOCKS * CODEWORD_WEIGHT))
    $fatal(1, "%0d of %0d flips placed", line.flips_done, 3 * PRBS_COMMIT_BLOCKS * CODEWORD_WEIGHT);
  read_counter(CNT_UNCORR, count);
  if (count != 0) $fatal(1, "%0d uncorrectable blocks on a noiseless line", count);
  $display("sd_rx_prbs_commit: %0d active PRBS_CHK_EN changes, %0d errors counted of %0d placed",
           prbs_changes, expected, line.flips_done);
  result("prbs_changes", $sformatf("%0d", prbs_changes));
  result("prbs_errors", $sformatf("%0d", expected));
  loopback_finish();
endtask
