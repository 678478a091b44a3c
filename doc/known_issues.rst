Known issues
============

Each line is a feature not built or not run, a missed target, a test that
fails, a check that is skipped or waived, or a weakness found by a review, a
probe or by reasoning. Tests listed here run in ``make test`` or in the
targets outside CI named below, and the failing ones are named in
``dv/tests/known_failures.txt``, so their failure does not fail the run.

Tests not run or not in CI
--------------------------

* Every HD top-level test builds with 64 engines. In the last run of
  ``.ci/run`` on a clean clone, all 122 HD and 48 SD top-level tests passed
  at product size, with the unit testbenches, the model tests and the
  coverage report. The HD list now holds 126 tests. The four added since
  (``rx_hdr_predict``, ``rx_chain_start_rows``, ``rx_relock_shorter`` and
  ``rx_mode_loop_512_256``) have run on their own on the 64-engine build,
  but not yet in a run of ``.ci/run``, so the coverage figures leave them
  out.
* ``.ci/run`` misses its half hour. On a clean clone it took 96 minutes on
  8 cores alone and 121 minutes beside two syntheses, before the mutant rows
  started longest first and the M47 proof was split into 58 partitions. Run
  alone with ``run_mutants.py --only`` under load, M47 now takes 359 s
  (1,826 s before) and each engine array row 1,018 to 1,227 s, at most two
  at once. The whole run has not been timed since. The HD top-level tests
  take about three hours of simulation between them.
* ``make test-dec-full`` (the 30 lowest and highest error rates of the
  decoder runs), ``make longrun``, ``make conflict-rules``, ``make synth`` and
  ``make pnr`` run outside CI, to keep ``.ci/run`` from growing further. The 30
  decoder runs passed in their last run, with the ``LATENCY`` reads checked.
* The SD build has no long run. Every SD top-level test runs on two seeds.
  The second (``<name>_s2``) also takes another line offset, and a rotation
  of 180 degrees except in ``sd_regs_reset_s2`` and ``sd_dec_4p35_s2``.
  ``sd_lock`` and ``sd_tx_commit_edge`` set their own line, so only their
  seed changes. The counter wrap at 2^64 is tested only in
  ``tb_msn_perf_mon``.
* ``sd_rx_prbs_commit`` switches ``PRBS_CHK_EN`` under traffic, but the
  specification places the change at a receive frame boundary and not at a
  client word. The errored blocks are therefore kept frames away from each
  change, and the words that the checker takes or leaves in the last cycles
  before a change are not tested.
* ``tb_msn_hd_engine_array`` runs at 16 engines, for the reason given in the
  test plan.
* No top-level test has run on a synthesized netlist. The whole HD and SD
  tops have not been synthesized, and each is several million cells (the HD
  window 3,352,282, the engine array 3,130,746, the SD decoder 6,228,951),
  where Icarus holds about 270,000 cells in 3 GB.
* ``make gls`` checks the reset from X unit by unit and not at the top. It
  holds the inputs idle, applies a one-cycle ``i_rst_n`` at the unit's own
  port and looks at the 16 cycles after the release, so a reset under traffic
  and the reset flops that the decoder adds for its large units are not
  checked at gate level. Units above 270,000 cells with their black boxes do
  not fit Icarus in 3 GB and are not run: the HD engine array (3,130,746
  cells), the syndrome store (6,245,466), its group (619,238) and commit unit
  (544,692), the window plane (622,634) and band (1,290,115), the SD engine
  (340,151), the SD buffers (645,465) and the SD decoder (6,229,591). The HD
  encoder (802,896 cells at synthesis), the window output unit, the whole
  window, the HD decoder and both tops had no netlist in the runs and are
  larger than the limit. The SD engine stages, the conflict record and the
  window bank and band row have no control output, so their runs only show
  that the netlist loads and simulates.
* ``make test`` is also the coverage run, and the coverage figures are those
  of the README. The lines and branches left unhit in the coverage runs so far
  are in ``msn_hd_window_out`` (the case items of ``first_beat_lead``,
  which Verilator counts as unhit although the function runs),
  ``msn_rx_egress_slots``, ``msn_frame_sequencer``,
  ``msn_rx_egress_descramble`` and ``msn_sd_dec_schedule``. That the
  cover-point checker adds no line point of its own was checked on an
  8-engine build. On the 64-engine build the report fails if it does.

Proofs
------

* ``make formal`` runs in CI beside the mutants. Its store proof, by
  k-induction (depth 6, one task per component index), shows that the
  syndromes the store holds equal a running sum of the syndrome contributions
  of every bit that ingest wrote and commits toggled, at GF(2^4), M_MAX = 8,
  E = 2 and T_MAX = 2. That this running sum equals the syndrome recomputed
  from the window data is checked only in the Verilator run of the same
  harness, because every solver tried stalled at step 3 or 4 on the
  recomputation.
* The transmit ingress, the egress FIFO and the beat queue are proved to keep
  order and to lose or duplicate nothing, the ingress with 8-bit client words
  and the egress FIFO with 8 entries, the block queue of
  ``msn_rx_latency`` with 6-bit stamps and 5-bit word ordinals, and the beat
  slice with 4-bit beats. Their full width and shipped depth are checked in
  simulation only.

Synthesis and layout
--------------------

* The HD top has not been timed as one. Its run (``make synth
  UNITS=msn_fec_hd``) needs the window chain, the scheduler and the decoder
  model, and its last run did not reach them. The paths
  between HD units are therefore checked only against the 30% port budget of
  each unit. The SD top is timed from its unit models and has no failing
  path (README, Top level), which covers the SD side of the shared units
  (ingress, frame builder, gearbox, aligner, deframer, egress).
* Port models (``syn/port_model.tcl``) carry setup and clock arcs and the
  combinational arcs of a unit, but no hold arcs, so hold between a decoder
  and its neighbours is not checked before layout.
* All ``make synth`` figures are before placement. Clocks are ideal and the
  ASAP7 libraries have no wire load model, so only pin loads count. The
  engine array meets the period by 84 ps on ``i_flush`` with its port budget
  through a conflict record. Wire delay will take part of this margin.
* The input budget is one path delay limit from all data inputs, not an input
  delay on each port, because OpenSTA did not finish a unit with tens of
  thousands of input delays. The path reports show a ``max_delay`` of
  1,554 ps in place of an input external delay. Hold paths from inputs take a
  matching minimum delay limit but are not reported.
* The whole syndrome store meets 450 MHz before placement with the rebuilt
  commit unit (``make synth UNITS=msn_hd_syndrome_store``, 2 hours 4 minutes
  with the group). Before repair it met by 47 ps only, because one
  ``check_mask_r`` bit of a check slice drives 1,140 pins through a single
  buffer. ``repair_design`` inserted 36,758 buffers, and the store then meets
  by 537 ps, on a path from a commit unit hit port to a group input. The
  commit unit meets by 711 ps on its own (544,692 cells, ``make synth
  UNITS=msn_hd_synd_commit``). Its worst path is the ``o_valid`` register,
  which drives 242 pins with a 495 ps slew, to the hit vector ports. The
  buffer trees will change once the store is placed.
* The timing model of the store group and of
  the commit unit is written from the slack of each port
  (``syn/port_model.tcl``), because ``write_timing_model`` did not finish a
  group, and it has no hold arcs. ABC drives the inverted clear of a slot,
  which feeds all 64 index units of a group, from one small buffer, so the
  group meets the period only after its inputs are buffered.
* A store group built from 64 copies of a module for one index unit
  synthesizes far faster than the sliced group, but Verilator repeats the
  cones that feed every copy and could not compile the store testbench built
  from it, so it is not in the design.
* The window plane, band and whole window meet 450 MHz only after OpenROAD
  ``repair_design -pre_placement`` has buffered the nets that fan out to their
  1,024 bank and 64 row models. Before repair the plane and the window miss by
  13,781 ps and the band by 396 ps in ``make synth``. The buffer trees (9,447
  buffers in a plane, 161,097 in the whole window) will change once the banks
  are placed.
* In ``make synth``, ``repair_design`` reported slew violations on 64 nets of
  the SD buffers, 16 of the SD output unit and 83 of the SD decoder, and
  inserted no buffer before placement. The decoder was repaired again in the
  last SD top run, which resized 6 cells and left it 498 ps of slack. The
  buffers have not been repaired again since the input budget took its
  present form.
* The full tops cannot be laid out on this machine, and neither can their
  large units. In ``make synth`` the HD engine array has 3,130,746 cells, the
  syndrome store 6,675,221 and the window 3,352,282, and the SD decoder
  6,228,951, against the 60,000 cells that a layout on 24 GB can hold. The SD
  engine (340,151 cells) and its extrinsic stage (172,316 cells) do not fit
  either. These units keep their figures from ``make synth``, taken before
  placement, and ``make pnr`` lays out only the blocks of its list, each on
  its own.
* In the last ``make pnr`` runs every block ran on two threads with at
  most 6 GB for all layout runs together, beside two large syntheses. A run
  that would have passed that share was stopped, and a block stopped in
  detailed routing was later resumed from its global routing where time
  allowed. The register block, the performance monitor, the scheduler and
  the SD algebra stage were routed with no router violation and meet setup
  and hold at both corners. The performance monitor peaked at 4.96 GB in
  detailed routing on two threads.
* The HD engine was not laid out again with the present SDC. Its run was
  stopped in detailed routing (the first optimization pass at 30%, after
  51 minutes) at 5.1 GB, to leave the share to the blocks before it in the
  list. After global routing it has 304 ps of setup slack (WC) and 26 ps of
  hold slack (BC), with 45 hold buffers from clock tree synthesis. Its routed
  figures in the README text are from the earlier SDC, with a minimum input
  delay of 20 ps.
* The SD syndrome stage was not routed again with the present SDC. It
  reached detailed routing twice and was stopped there, at up to 2.6 GB,
  because the share was full. After global routing it has 795 ps of setup
  slack and 6 ps of hold slack, both at WC. Its earlier routed run, with a
  minimum input delay of 20 ps, met setup and hold with no router violation.
* The store index unit (``msn_hd_synd_group_e1``, the group at E = 1) has not
  been routed. It reached detailed routing and was stopped there at 2.7 GB
  because the share was full, and its resumed run was stopped at once to
  leave the share to the blocks before it in the list. After global routing
  it has 909 ps of setup slack and 70 ps of hold slack, both at WC. Its
  crossing parity trees take one engine, not 64.
* The conflict record is laid out only up to global placement
  (``make pnr BLOCKS=msn_hd_conflict_record``), and this has not been reached.
  Synthesis gave 83,818 cells in 15 minutes at 1.3 GB. Setup repair in the
  floorplan step then started from -413 ps on ``o_record``, before any
  buffering, because the SDC gives a combinational block an input and an
  output budget of 30% of the period each and leaves 888 ps for its paths.
  The step was stopped twice at the share, the second time with repair
  limited to the worst 5% of the failing outputs for total slack. The
  record keeps its ``make synth`` figure (894 ps of slack), and the engine
  array that holds it meets the period by 84 ps in ``make synth``.
* The SD metric stage (42,567 cells) has been placed only. After detailed
  placement, with estimated parasitics and ideal clocks, it has 395 ps of
  setup slack (``make pnr BLOCKS=msn_sd_eng_metric``). Its detailed routing
  needs about 10 GB, as the select stage did (10.2 GB on four threads in
  89 minutes), more than the layout share, and was not tried again.
* In ``make pnr``, inputs that reach a register or a macro pin through
  little logic missed hold after clock tree synthesis while the SDC gave
  every input a minimum delay of 20 ps from the ideal clock at the port,
  because the capturing register sits behind the clock tree. Hold repair
  then stopped at its buffer limit and failed the step in the band row
  (1,024 ``o_band`` registers, 72 ps short), the SD select stage (1,536
  first-level sort registers, 200 ps short) and the window bank (94 macro
  write address and data pins, 77 ps short). The SD metric stage showed the
  same in 365 registers (up to 291 ps short). The SDC now adds 100 ps of
  clock latency for the launching register in the parent to the minimum
  input delay. With it the window bank, the band row and the SD select stage
  route with the normal flow, and hold repair closed the select stage with
  3,016 buffers on its first sort level.
* The band row figures of the README come from a ``make pnr`` run on the
  present RTL and SDC before the last one. The last run routed with no
  router violation and was stopped while it wrote its results, so it gave
  the cell count only.
* The HD window at m = 512 holds 7.08 Mbit of SRAM in 2,368
  ``fakeregfile_128x64`` macros and 274 kbit of flops, against the 2 Mbit of
  received bits that eight blocks need. It has nine block slots because the
  arriving block is written into the slot being output, and each slot is kept
  three times (received bits, row flips, column flips), so that corrected ones
  and zeros are counted exactly and every flip of a slot commits in one
  cycle (HD window store, Memory budget).
* The window flip planes use 28% of each ``fakeregfile_128x64`` macro, and
  the SD decoder buffers 35% of theirs (640 macros). The ASAP7
  ``fakeregfile_128x64`` Verilog model in the platform is the single-port one,
  and the polarity of its enables is assumed active high.

Failing tests
-------------

No test of ``make test`` fails at present, and ``dv/tests/known_failures.txt``
lists none.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 55 rows over 19 units. M57 and M58 were
drawn from the two-entry beat slice when it joined the table, with the frame
builder's testbench as its test. Rows whose lines only
moved keep their text with the new line number, and M13 follows the deframer
gearbox line that is now written per bit plane. M12 and M26 were killed and
left the table when their lines were removed from the RTL. M36 left when the
commit unit's parity-bit decode that it changed was removed, and M56 was
drawn from the store in its place. M45, a scheduler
row that inverts the condition of the scheduler's engine-count check, once
left the table because the check then fires on the shipping E = 64 and no
build of the scheduler exists; M55 was drawn in its place. M45 is back with
its original fault as an extra row, and M55 stays. M45 is waived, the only
waiver of the table: every build with it stops at that elaboration check, so
no test can run on it, and it is not equivalent. Later draws leave parameter
checks out.

* M21 and M22 (deframer tracker), M31 (PRBS31 checker
  ``check_enable_r``), M52 (SD decoder schedule ``old_valid_r``), M20
  (aligner ``check_en_r2``) and M08 (ingress ``fetch_first_r``) change a
  reset value, or a default, that no port can show. They are proved
  equivalent from reset with SymbiYosys (test plan, Mutants), so no survivor
  is left as a known issue and M45 is the one waiver. M21 compares ``o_info_tag`` only
  while ``o_info_valid`` is high, and M22 compares ``o_info_hdr_err`` only
  while ``o_info_valid`` and ``o_info_emit`` are high, because the deframer
  reads them only then.
* M52, M20 and M08 are proved by k-induction with lemmas that the proof
  asserts along with the outputs. Every register is equal in the two copies,
  with these exceptions:

  - ``old_valid_r`` may differ while ``phase_r`` is ``TIMER_MAX`` (M52);
  - ``check_en_r2``, ``check_en_r3`` and ``check_en_r4`` may differ while
    the valid of their own stage is low (M20);
  - ``fetch_first_r`` may differ while ``fetch_count_r`` is 0, and a queue
    entry while its index is not below ``queue_count_r`` (M08).
* M47 (SD encoder) changes only the condition of a parameter check that fires
  in neither form. It is proved equivalent by ``dv/mutants/eqy/M47.eqy``,
  which ``make mutants`` runs whenever the row survives.
* Without the lemmas, the proofs of M52, M20 and M08 (ABC's signal
  correspondence and PDR) did not finish in an hour. Signal correspondence
  cannot merge the registers that the changed register reaches, so PDR had
  to find the invariant over all of them.
* M08 is equivalent only with ``o_head_data`` read while ``o_head_valid`` is
  high. After a reset the queue loads words in the order of the wrong
  ``fetch_first_r`` into entries beyond its count, where ``o_head_data``
  shows them with ``o_head_valid`` low. A bounded check (``abc bmc3``) with
  the head words compared in every cycle gives a counterexample at step 6,
  with ``o_head_valid`` low throughout. The proof compares the head words
  under that condition, assumes ``i_pop`` no larger than the number of valid
  heads, and cuts the bank read data to one free value that both copies
  share, with the bank ports compared in every cycle.
* M39, M40 and M41 (engine array) are killed.

The proof times below were measured by the runner of ``make mutants``
(``dv/mutants/run_mutants.py``), run on these rows alone with ``--only``.

===  ==========================  =====  ==========================================
Row  Module                      Tasks  Result
===  ==========================  =====  ==========================================
M21  ``msn_rx_deframe_tracker``  2      PASS in 5 s
M22  ``msn_rx_deframe_tracker``  2      PASS in 5 s
M31  ``msn_prbs_checker``        1      PASS in 42 s
M52  ``msn_sd_dec_schedule``     1      PASS in 1 s (k-induction, yices)
M20  ``msn_rx_aligner``          2      PASS in 197 s (k-induction, yices)
M08  ``msn_tx_ingress``          1      PASS in 138 s (k-induction, Bitwuzla)
===  ==========================  =====  ==========================================

Weaknesses
----------

* ``make elab`` elaborates the HD top at 64 engines with the engine, the
  conflict record, the syndrome group and the window flip plane as black
  boxes, and checks each of them once on its own. A combinational loop
  through the ports of a black box is not seen.
* Only the engine is verilated as a hierarchical block in the HD top-level
  build. Verilator 5.052 verilates a parameterized ``hier_block`` on its own,
  but the final run ignores its library and compiles every instance again (an
  open Verilator issue, "Parametrized hierarchical blocks are broken"). The
  engine takes its tag width from the scheduler package and has no parameters.
  The conflict record (16 instances) and the window plane (2) take the engine
  count, which the top and the unit testbenches set, and the syndrome group
  (8) also runs at GF(2^4) in the formal check, so all three keep their
  parameters and are compiled per instance.
* Every block whose own header was a header error is output as
  uncorrectable, and so is the block before it when the two form a pair. A
  block that decoded correctly is therefore marked when its own header or the
  next one alone failed (about 4 headers in 10,000 fail at a BER of 5e-3, so
  about 8 blocks in 10,000 are marked). This is what keeps a new-mode block
  read in the old layout after a t rise, and the last old block after a
  far-end restart whose first frame has a header error, from leaving
  unmarked.
* The window holds the output of a period's block 0 until the header of the
  frame that opened the period is decided (13 cycles after the line word
  holding header bit 127). On a line with a long gap inside a header this
  delays that output, so the latency is fixed only on a line without gaps, as
  the specification states.
* The SD build takes the BIP pairing from the deframer's chain flag, and the
  HD build from the scheduler. After a loss the SD build compares nothing
  across the loss, as the specification requires, and ``sd_loss`` matches the
  model's ``CNT_BIP_ERR`` there. Across an RX soft reset it is checked by
  ``sd_srst`` and ``sd_burst_srst``.
* Crossings into a pair entry cleared by a chain restart are dropped for
  L_D + 2 cycles by ``msn_hd_decoder``. ``tb_msn_hd_syndrome_store`` applies
  the same drop in its own reference and requires such crossings on every
  seed, so it tests the store under the drop but not the drop logic itself.
  At the top level only ``rx_mode_split_noisy`` reaches the drop (the cover
  point ``cp_restart_crossing_drop``, three hits in its coverage database
  of ``make test``).
  On a line without gaps the first beat of a block comes before the first
  slot of the period that pairs its predecessor's rows, so no such decode is
  in flight when the entry is cleared. The test splits the first header of
  a new mode by a line gap of 70 cycles at m = 320, with line errors, so
  that row flips of the last old block commit just after the first beat of
  the new block. The drop logic is therefore checked at one timing only.
* The stored-syndrome checker stops comparing a neighbour pair when a commit
  marks it as not existing, so a flag cleared in error is caught only by the
  output comparison with the model.
* Band 0 of the window output has 0 cycles of slack in every legal
  configuration at 64 engines, so one more cycle in the fill path fires
  ``band_due_a``. The bound script copies the output leads and the fill
  policy from the RTL as typed-in constants, and a 606-phase sweep showed they agree today.
* The window store has no read-modify-write forwarding. It relies on the
  scheduler never touching one flip word twice within two cycles, which the
  assertion ``flip_word_spacing_a`` checks on its inputs.
* The deframer's header decision has no spare cycle before the block starts
  (guarded by an assertion).
* The SD decoder starts a period 24 cycles after the next frame start and
  assumes the deframer has delivered the last beat of the block by then
  (assertion ``a_complete_at_tick``). It held in every SD top-level test, at
  frame spacings of 124 and 126.7 cycles and in the bursts of 3 and 20 frames
  at full line rate (``sd_overrun`` and ``sd_overrun_long``).
* The SD decoder needs the first beat of a block no earlier than 9 cycles
  after its frame start and the last no earlier than 64 (assertions
  ``a_first_beat_late`` and ``a_last_beat_late``). The deframer delivers the
  first beat 9 cycles after the frame start at the earliest, so it has no
  spare cycle. In the worst case of a full-rate burst, two decoded blocks
  followed by frame starts 102 cycles apart, the buffer of the block before
  the previous one is free one cycle before that first beat, and two cycles
  before it on a real line, where two consecutive frames never both take 102
  cycles. The unit testbench sends its burst at that earliest first beat.
* The decoder drops a block that is still arriving at a loss, and the
  aligner flags the loss while the deframer still holds the last beats of
  the block before it. ``msn_fec_sd`` therefore holds the loss and the fall of
  sync at the decoder until that block's last beat, so the block is delivered
  as the specification requires. The HD build does not need this hold.
* ``sd_tx_srst`` checks the APB access and the client handshake in the first
  cycle after the TX soft reset, but not that this word arrives, because the
  looped-back receiver keeps the old framing up to the fifth bad alignment
  word and loses the first frames after the release. The words from the
  relock on are compared in order.
* The DR-1 stress test (m = 256, W = 5, three passes at 6e-3) drops 3,805
  of 30,946 decodes (12%) in ``make test`` and matches the model bit for
  bit. A position recorded twice in one record cannot occur in operation, so
  that row of the rule is reached only in the engine array testbench, which
  drives the decision directly.
* Blocks soon after lock can be uncorrectable at moderate error rates (m =
  512, W = 7, two passes at 1e-3 for t = 3 and 2e-3 for t = 4), in the design
  and in the model alike, so the 64-engine rate tests run at 1e-4 to 5e-4.
  The first block of a window has no pair with its predecessor, so its rows
  are never decoded and one column with more than t errors leaves it and the
  next block uncorrectable. The lowest rates of the decoder runs keep the
  chance of this at 1% or below per run.
* The long run covers 50,000 frames, far too few to show a false-loss
  interval like the one in DR-12 (the test plan, Long run, gives the rates),
  so the margin of ``RX_CFG.TOL`` = 6 at 2e-2 rests on the binomial estimate.
* The counter wrap test forces the two halves of a ``msn_perf_mon`` counter
  below 2^64, with assertions off for those cycles, because the specification
  gives no preset. It names two registers of the module body.
* The SD engine is about 483,000 generic cells in ``make synth`` (16 would
  be about 7.7 M). The SD scale factors were tuned on 24 to 40 blocks per
  setting and are not checked against a published curve.
* The register header test reads the RTL constants with regular expressions,
  so a restructure of ``msn_regs`` stops it with an error.
* The ``rx_mode_*`` cases read ``IRQ_STATUS.RX_MODE_CHANGE`` every few
  cycles. The specification gives the frame at which the receiver switches
  but not the cycle in which the bit is set, so each switch is only placed
  between the first line word of the first frame of the new mode and the
  header decision of the frame after it. A set within one frame of
  ``RX_MODE_VALID`` rising is taken as the first header after the lock and
  is not counted, because the specification does not say whether that header
  sets the bit.
* ``CNT_TX_FRAMES`` is compared exactly only in ``tx_commit_frame``, in the
  snapshot two cycles after each commit, which counts exactly the frames that
  keep the old set. Everywhere else, and in the SD build, it is checked
  against bounds from the frames seen on the transmit line, because frames
  the builder has started need not have reached the line.
* The 100-frame decoder runs read ``LATENCY`` about twice a frame. The
  specification does not give the cycle in which the register takes a new
  value, so a read that meets the first word of a block may return the
  block before it, and the check allows either.
* The configuration limit at 64 engines is tested exactly at its bound only
  for m = 320, where 4 x (5 - 1) x 1,280 equals 64 x 320. For the other m no
  set meets the bound exactly, and the set closest to it is used.
