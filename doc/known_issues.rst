Known issues
============

Each line is a feature not built or not run yet, a missed target, a test that
fails, or a weakness found by a review, a probe or by reasoning. Tests listed
here run in ``make test`` or in the outside-CI targets named below, and the
failing ones are named in ``dv/tests/known_failures.txt``, so their failure
does not fail the run.

Not built or not run yet
------------------------

* The SD top-level tests run on one seed each, and the SD build has no long
  run. Receive commits under traffic are tested in ``sd_rx_cfg_traffic``
  through ``TOL``, the only receive field besides ``PRBS_CHK_EN`` that has an
  effect in the SD build. A change of ``PRBS_CHK_EN`` under traffic is not
  tested.
* The SD receive model does not predict ``CNT_LOF_FRAMES`` after a loss of
  frame, so ``sd_loss``, ``sd_tx_srst``, ``sd_tx_commit_frame`` and
  ``sd_rx_cfg_traffic`` leave it unchecked. The counter wrap at 2^64 is tested
  only in ``tb_msn_perf_mon``.
* Every HD top-level test builds with 64 engines, and the 16-engine top
  build is gone. In the latest dry run of ``.ci/run``, on a clean clone with
  the RTL and tests of the final tree, all 118 HD and 21 SD top-level tests
  passed, the 13 added HD tests (``rx_rate_w8_<m>_<t>`` and
  ``rx_mode_lost_noisy``) among them.
* ``rx_cfg_limit_<m>`` now takes its legal path: the set at the limit is
  applied before sync, and the sets one pass and one block above it are
  rejected under traffic. A set rejected before sync, which the 16-engine
  form checked, is no longer tested.
* The syndrome store meets 450 MHz by 597 ps before placement only without
  its commit unit, and the full HD top has not been synthesized. The commit
  unit was synthesized on its own (1,606,750 cells, 16,043 flops), but its
  timing run ran out of the 7 GB limit, so ``make synth
  UNITS=msn_hd_syndrome_store`` stops at that step and the store's figure
  comes from its steps run outside the target with the commit unit as a stub. The paths
  from the commit unit into the groups and the shell are not timed, and the
  commit unit maps with a single ABC round. A group built from 64 copies of a
  one-unit module also synthesized, but Verilator could not compile the store
  testbench built from it in useful time, so it is not in the design.
* The window plane, band and whole window meet 450 MHz in ``make synth
  UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"`` only after
  OpenROAD ``repair_design -pre_placement`` has buffered the nets that fan out
  to their 1,024 bank and 64 row models. The plane then has 1,185 ps, the band
  675 ps and the whole window 853 ps of slack, the last on a register path of
  30 levels from the output unit to a fill read enable of the column plane.
  Before repair the plane and the window miss by 13,781 ps and the band by
  396 ps. Placement has not been run, so wire loads are not in these figures,
  and the buffer trees (9,447 buffers in a plane, 161,097 in the whole
  window) will change once the banks are placed.
* The timing run gives inputs their 30% budget as one path delay limit from
  all data inputs, not as an input delay on each port, because OpenSTA did not
  finish a unit with tens of thousands of input delays. The path reports show
  a ``max_delay`` of 1,554 ps in place of an input external delay. Hold paths
  from inputs take a matching minimum delay limit but are not reported. The
  repair step uses the same budget. On the SD output unit it made the same
  repair as before (no buffer, no resizing), and the SD buffers and decoder
  have not been repaired again.
* The engine array meets 450 MHz by 84 ps in ``make synth``, on the flush input
  with its 30% port budget through a conflict record. The conflict record on
  its own meets it by 894 ps, timed without port budgets because it has no
  registers.
* The SD units have figures from ``make synth UNITS="msn_sd_engine
  msn_sd_decoder msn_sd_encoder"`` (table in the README), with the engine
  built from its five stage modules. Every SD unit meets 450 MHz before
  placement. The engine has 667 ps and the encoder 631 ps of slack. The
  buffers, the output unit and the decoder, measured by ``make synth
  UNITS="msn_sd_dec_output msn_sd_dec_buffers msn_sd_decoder"``, have
  1,259 ps, 844 ps and 576 ps, since their macro enables and addresses are
  registered for each group of at most 16 macros. They used to miss the
  period by up to 18,120 ps on one cell that drove every macro of a RAM
  wrapper. None of these units has been placed, so wire loads are not in the
  figures, and the layout flow has not been run on them.
* ``make pnr`` lays out each block of its list on its own, and the routed
  blocks are timed at WC and BC from ``6_final.odb`` and its extracted
  parasitics. The scheduler, performance monitor, HD engine and the SD
  algebra and syndrome stages route with no router violation and meet setup
  and hold at both corners. The register block keeps its figures from an
  earlier run and was not laid out again. The gate-level test of a
  synthesized netlist has not been run.
* Inputs that reach a register or a macro pin through little logic miss hold
  after clock tree synthesis. The constraint gives every input a minimum delay
  of 20 ps from the ideal clock at the port, while the capturing register
  sits behind the clock tree. Hold repair then stops at its buffer limit and
  fails the step in the band row (1,024 ``o_band`` registers, 72 ps short),
  the SD select stage (1,536 first-level sort registers, 200 ps short) and the
  window bank (94 macro write address and data pins, 77 ps short). The SD
  metric stage showed the same in 365 registers (up to 291 ps short). The
  band row and the bank are therefore routed without timing repair
  (``SKIP_CTS_REPAIR_TIMING`` and ``SKIP_INCREMENTAL_REPAIR`` in
  ``syn/Makefile``). Routed with no router violation, the band row misses
  hold by 21 ps (WC) and 24 ps (BC) and the bank by 76 ps (WC) and 58 ps
  (BC), and both meet setup by over 700 ps. A minimum input
  delay that includes the clock latency of the launching register in the
  parent should remove these misses, but it has not been tried.
* The SD select (33,211 cells) and metric (42,567 cells) stages fit the
  machine but not a layout slot of 6 GB in detailed routing, since the HD
  engine (25,350 cells) peaked at 7.9 GB there. They have been placed only.
  After detailed placement, with estimated parasitics and ideal clocks, the
  select stage has 745 ps and the metric stage 395 ps of setup slack.
* The conflict record (83,818 cells) is larger than the 60,000 cells that a
  layout on a 24 GB machine can hold, so it is not in the layout list. The
  same holds for the SD engine (340,151 cells), its extrinsic stage
  (172,316 cells) and every top. The syndrome store is 7.7 million cells with
  its commit unit, the engine array 3.1 million, the window 3.4 million and
  the SD decoder 6.2 million, and the whole HD top has not been synthesized.
  These units keep their figures from ``make synth``, taken before placement.
  The store is cut into the cones of its index units only inside synthesis,
  and the design has no module for one index unit, so there is no index unit
  to lay out on its own.
* ``tb_msn_hd_engine_array`` runs at 16 engines, for the reason given in the
  test plan. The unit testbenches build with fully unrolled loops, as before,
  and compile their C++ at ``-O1``.
* The 45 decoder runs at the product configuration (``dec_<m>_<t>_<rate>``,
  every HD mode at W = 7 and two passes over 100 frames at three error rates)
  are split between ``make test`` (the 15 middle rates, which pass) and
  ``make test-dec-full`` (the 30 lowest and highest rates, outside CI, to keep
  ``.ci/run`` near its hour). All 30 passed on the current tree, with the
  ``LATENCY`` reads of the decoder runs checked, in 20 minutes at eight jobs
  including the build.
* ``make coverage`` runs outside CI. It reruns every list of ``make test``
  with line, branch and cover-point coverage and passed its first full run
  with lines at 2,569 of 2,574 (99.8%), branches at 1,107 of 1,116 (99.2%) and
  all 51 cover points hit. It took about 2 hours 8 minutes with its three
  groups run one after another (about 55 minutes with them in parallel), so
  adding it to ``.ci/run`` would take the run well past its hour. Those
  figures predate the change that leaves testbench code out of the line
  counters, which was run only on ``tb_msn_rx_aligner``. The unhit branches
  are in ``msn_hd_window_out`` (``first_beat_lead``), ``msn_frame_sequencer``,
  ``msn_rx_egress_descramble`` and ``msn_sd_dec_schedule``.
* ``make formal`` runs in CI beside the mutants. Its store proof, by
  k-induction (depth 6, one task per component index), shows that the
  syndromes the store holds equal a running sum of the syndrome contributions
  of every bit that ingest wrote and commits toggled, at GF(2^4), M_MAX = 8,
  E = 2 and T_MAX = 2. That this running sum equals the syndrome recomputed
  from the window data is checked only in the Verilator run of the same
  harness, because every solver tried stalled at step 3 or 4 on the
  recomputation. The transmit ingress, the egress FIFO and the beat queue are
  proved to keep order and to lose or duplicate nothing, the ingress with
  8-bit client words and the egress FIFO with 8 entries. Their full width and
  shipped depth are checked in simulation only, and the block queue of
  ``msn_rx_latency`` has no proof.

Failing tests
-------------

No test of ``make test`` fails at present, and ``dv/tests/known_failures.txt``
lists none.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 53 rows over 18 units. Rows whose lines only
moved keep their text with the new line number, and M13 follows the deframer
gearbox line that is now written per bit plane. M12 and M26 were killed and
left the table when their lines were removed from the RTL. M45, a scheduler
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

The proof times below are those of ``dv/mutants/run_mutants.py --only``,
the runner of ``make mutants``. The hour-long runs without lemmas were made
outside the runner with ABC's signal correspondence and PDR, on a machine whose load
average was near 20 on 8 cores.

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

In the latest dry run of ``.ci/run`` (table as it was before M08, M20 and
M52 were proved), ``make mutants`` took 19 minutes at eight jobs, 60 minutes
of row time in all. An engine array row took 7 to 8 minutes and the eqy
proof of M47 7.5 minutes.

Weaknesses
----------

* ``make elab`` elaborates the HD top at 64 engines with the engine, the
  conflict record, the syndrome group and the window flip plane as black
  boxes, and checks each of them once on its own. A combinational loop
  through the ports of a black box is not seen. The HD part passed in 4
  minutes with a peak of 5.0 GB.
* Only the engine is verilated as a hierarchical block in the HD top-level
  build. Verilator 5.052 verilates a parameterized ``hier_block`` on its own,
  but the final run ignores its library and compiles every instance again (an
  open Verilator issue, "Parametrized hierarchical blocks are broken"). The
  engine takes its tag width from the scheduler package and has no parameters.
  The conflict record (16 instances) and the window plane (2) take the engine
  count, which the top and the unit testbenches set, and the syndrome group
  (8) also runs at GF(2^4) in the formal check, so all three keep their
  parameters and are compiled per instance.
* The engine array meets 450 MHz before placement with 84 ps of slack, on a
  path from ``i_flush`` with a 30% port budget through a conflict record. The
  top level has to check that budget.
* Every block whose own header was a header error is output as
  uncorrectable, so a block that decoded correctly is also marked when its
  header alone failed (about 4 blocks in 10,000 at a BER of 5e-3). This is
  what keeps a new-mode block read in the old layout after a t rise from
  leaving unmarked.
* After a far-end restart into another t whose first header fails to decode,
  the new block still pairs with the last old block, whose header is good and
  which is not marked. Its decodes could flip bits of that old block. We
  judge a clean wrong result very unlikely, but it is not proved.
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
  seed, so it tests the store under the drop but not the drop logic itself,
  which only the top-level tests reach.
* The stored-syndrome checker stops comparing a neighbour pair when a commit
  marks it as not existing, so a flag cleared in error is caught only by the
  output comparison with the model.
* Band 0 of the window output has 0 cycles of slack in every legal
  configuration at 64 engines, so one more cycle in the fill path fires
  ``band_due_a``. The bound script copies the output leads and the fill
  policy from the RTL as typed-in constants, and a 606-phase sweep showed they agree today.
* The window flip planes use 28% of each ``fakeregfile_128x64`` macro, and
  the SD decoder buffers 35% of theirs (640 macros). Neither has been through
  layout.
* The window store has no read-modify-write forwarding. It relies on the
  scheduler never touching one flip word twice within two cycles, which the
  assertion ``flip_word_spacing_a`` checks on its inputs.
* The deframer's header decision has no spare cycle before the block starts
  (guarded by an assertion).
* ``i_flush`` of the engine array comes straight from the ``RX_SRST`` flop of
  the register block through ports only. Its fan-out at the top level has
  not been timed.
* The SD decoder starts a period 24 cycles after the next frame start and
  assumes the deframer has delivered the last beat of the block by then
  (assertion ``a_complete_at_tick``). It held in every SD top-level test, at
  frame spacings of 124 and 126.7 cycles and in a burst at full line rate.
* A burst of more than three frames at full SD line rate can lose blocks.
  Each tick is then held back 9 cycles more than the one before, and once
  the hold-back passes about 13 cycles plus the delay from a frame start to
  the first beat of its block, a block finds no free buffer and is not
  taken. The specification does not say what happens to such a block, and
  the model keeps it. ``sd_overrun`` sends three frames at full rate, and
  every block passes.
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
  of 30,946 decodes (12%) under the agreeing conflict rule, against 46%
  under the earlier rule, and matches the model bit for bit. A position
  recorded twice in one record cannot occur in operation, so that row of the
  rule is reached only in the engine array testbench, which drives the
  decision directly.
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
* The ASAP7 ``fakeregfile_128x64`` Verilog model in the platform is the
  single-port one, and the polarity of its enables is assumed active high.
* The SD engine is about 483,000 generic cells (16 would be about 7.7 M). The
  SD scale factors were tuned on 24 to 40 blocks per setting and are not
  checked against a published curve.
* The register header test reads the RTL constants with regular expressions,
  so a restructure of ``msn_regs`` stops it with an error.
* The encoder's stall enable reaches 59,017 flops with 839 ps of slack before
  placement. Wire delay will take part of it.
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
* The HD top-level tests commit receive sets outside the ranges of the
  configuration limit (W of 0, 4 and 9, no pass at one m) only under
  traffic, in ``rx_cfg_limit_<m>``, and never before sync. The
  configuration limit at 64 engines is tested exactly at its bound only for
  m = 320, where 4 x (5 - 1) x 1,280 equals 64 x 320. For the other m no set
  meets the bound exactly, and the set closest to it is used.
