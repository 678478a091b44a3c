Known issues
============

Each line is a feature not built or not run yet, a missed target, a test that
fails, or a weakness found by a review, a probe or by reasoning. Tests listed
here run in ``make test`` or in the outside-CI targets named below, and the
failing ones are named in ``dv/tests/known_failures.txt``, so their failure
does not fail the run.

Not built or not run yet
------------------------

* The SD decoder units have no rows in the mutant table yet. Their tests now
  run in ``make test``, but their share of the table has not been drawn.
* The SD top-level tests run on one seed each. The SD build has no long run
  and no test of a receive shadow commit under traffic.
* Every HD top-level test now builds with 64 engines, and the 16-engine top
  build is gone. The merged list has not run in full on one 64-engine build.
  On a build of an earlier state (C++ mostly at ``-O0``), ``regs_reset``,
  ``irq`` and ``cnt_snapshot`` passed. That build simulates about 37 cycles a
  second, so the list may not fit the time of ``.ci/run`` at eight jobs. The
  list has not been timed.
* ``rx_cfg_limit_<m>`` now takes its legal path: the set at the limit is
  applied before sync, and the sets one pass and one block above it are
  rejected under traffic. A set rejected before sync, which the 16-engine
  form checked, is no longer tested.
* The receive shadow commit under traffic is not tested, a
  transmit commit in the exact cycle of a frame boundary is not pinned
  (commits within a few cycles of a boundary are skipped by the test), and the
  reset tests run in the HD build only.
* The syndrome store, the window and the SD decoder have no synthesis
  figures at product size, and the full HD top has not been synthesized. One
  group of 64 index units of the store ran out of 8 GB in ABC with the area
  script and did not finish in 40 minutes with the speed script. The window
  plane needed more than 10 GB in Yosys and ABC together and was stopped, the
  window output unit ran out of 8 GB in ABC with the area script, and the
  band was stopped in ABC. The SD units have not run. The engine
  array has not been rerun through ``make synth`` since the conflict record
  changed. Its figures are from a hand-timed run with the engine as an
  OpenSTA timing model.
* ``make pnr`` has run on ``msn_regs`` only. The other blocks in its list
  (``msn_perf_mon``, ``msn_tx_gearbox``, ``msn_rx_aligner``, ``msn_hd_engine``)
  have not been laid out, and the gate-level test of a synthesized netlist has
  not been run.
* The 64-engine runs of ``tb_msn_hd_window`` (band-fill slack exactly as
  derived) are by hand. ``make test`` builds the window testbench with 16
  engines. The unit testbenches build with fully unrolled loops, as before.
* The 45 decoder runs at the product configuration (``dec_<m>_<t>_<rate>``,
  every HD mode at W = 7 and two passes over 100 frames at three error rates)
  have not run on the design, because no 64-engine testbench build of this
  state has finished. Their rates were chosen with the model alone, and the
  split between ``make test`` (middle rates) and ``make test-dec-full``
  (lowest and highest rates) rests on an estimate of their run time.
* ``make coverage`` and ``make formal`` do not exist yet. They join once every
  unit runs at the top level in both builds.

Failing tests
-------------

These ran once on the 64-engine build and fail. They are named in
``dv/tests/known_failures.txt``.

* ``rx_cfg_traffic``: after a commit that changes W, ``STATUS.RX_CFG_WAIT`` is
  set but ``RX_ACTIVE`` already reads the new set, where the specification
  keeps the old set active until the window is empty.
* ``tx_commit_edge``: a transmit commit written one cycle before the cycle in
  which ``CNT_TX_FRAMES`` counts a frame does not reach that frame. The
  specification does not tie the transmit frame boundary to a cycle seen at
  the ports, so the test takes the counter's cycle as the boundary.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 34 rows. Rows whose lines only moved keep
their text with the new line number, and M13 follows the deframer gearbox
line that is now written per bit plane. Five rows survive, and each changes a
reset value or a default that no port can show.

* M21 and M22 (deframer) are waived as equivalent, with the reason in the
  table.
* M08 (ingress ``fetch_first_r``), M20 (aligner ``check_en_r2``) and M31
  (PRBS31 checker ``check_enable_r``) are equivalent by argument (M08 and M20
  also by a lockstep simulation of the original against the mutant), but not
  proved with eqy. They are listed here and in the table's resolution column
  and do not fail the run.

Weaknesses
----------

* ``make elab`` elaborates the HD top at 64 engines with the engine, the
  conflict record, the syndrome group and the window flip plane as black
  boxes, and checks each of them once on its own. A combinational loop
  through the ports of a black box is not seen. The HD part passed in 4
  minutes with a peak of 5.0 GB.
* Hierarchical verilation does not help the HD build with Verilator 5.052.
  A parameterized ``hier_block`` is verilated and compiled on its own, but
  the final run ignores its library and compiles every instance again
  (an open Verilator issue, "Parametrized hierarchical blocks are broken").
  The engine, the conflict record, the syndrome group and the window plane
  all have parameters. A block without parameters works, as in the SD build.
  Wrappers without parameters around the product configuration of these
  modules would let it work: the 64 engines alone are 146 MB of the 330 MB of
  generated C++, against 2.7 MB for one compiled engine.
* The 64-engine HD testbench build still takes longer than the 15 minutes
  aimed at (figures in the README). Its test sequence compiles into one
  coroutine of about 20 MB of C++, because Verilator inlines every register access
  task and cannot leave a task that uses testbench variables out of line.
* The engine array meets 450 MHz before placement with 86 ps of slack, on a
  path from ``i_flush`` with a 30% port budget through a conflict record. The
  top level has to check that budget.
* A mode change on a gapped line is now switched from the header decision.
  It can still start an old output (assertion ``a_switch_before_output``)
  when the header of the first new frame is split over two line words with a
  long gap between them, because the header decision itself is then late.
  The scheduler testbench ties the header-decision inputs low, so only the
  top-level test ``rx_mode_gap`` covers that path.
* When t rises at one m and W + 1 or more new frames pass without two
  adjacent decoded headers, the new-mode blocks that leave the window before
  the switch are read in the old layout. A t = 3 or t = 4 codeword is also a
  t = 2 codeword, so such a block can leave as a clean old-mode block with
  wrong words and no ``o_rx_tuser``. The specification allows this outcome.
  Marking these blocks uncorrectable needs a sticky flag in the deframer's
  header tracker and has not been done.
* The SD build takes the BIP pairing from the deframer's chain flag, and the
  HD build from the scheduler. After a loss the SD build compares nothing
  across the loss, as the specification requires, and ``sd_loss`` matches the
  model's ``CNT_BIP_ERR`` there. Across an RX soft reset it is checked by
  ``sd_srst`` and ``sd_burst_srst``.
* Crossings into a pair entry cleared by a chain restart are dropped at the
  store for L_D + 2 cycles. No directed test covers it.
* ``LATENCY`` relies on the egress giving the payload count one cycle after
  ``o_block_out``.
* The stored-syndrome checker stops comparing a neighbour pair when a commit
  marks it as not existing, so a flag cleared in error is caught only by the
  output comparison with the model.
* Band 0 of the window output has 0 cycles of slack in every legal
  configuration at 64 engines, so one more cycle in the fill path fires
  ``band_due_a``. The bound script copies the output leads and the fill
  policy from the RTL by hand, and a 606-phase sweep showed they agree today.
* The window flip planes use 28% of each ``fakeregfile_128x64`` macro, and
  the SD decoder buffers 35% of theirs (640 macros). Neither has been through
  layout.
* The window store has no read-modify-write forwarding. It relies on the
  scheduler never touching one flip word twice within two cycles.
* The deframer's header decision has no spare cycle before the block starts
  (guarded by an assertion), and a loss that arrives after that decision
  still lets the block through.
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
* The DR-1 stress test (m = 256, W = 5, three passes at 6e-3) drops 46% of
  its decodes by the conflict rule and still matches the model bit for bit.
  The rule keeps the output exact, but at that load most repeated decodes
  are lost.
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
