Known issues
============

Each point is a feature not built, a missed target, a failing test, a
skipped or waived check, or a weakness, with its reason. No test fails at
present, and ``dv/tests/known_failures.txt`` lists none.

Synthesis, layout and netlists
------------------------------

* The tops and the units above about 60,000 cells are not laid out, because
  a layout on the 24 GB build machine holds no more. The receive latency
  unit, the PRBS checker and the SD shared units are not in the layout list.
* Two blocks of the layout list fail ``make pnr`` (Implementation, Layout).
  Global routing of the SD metric stage ends with congestion at 50% core
  use, and floorplan setup repair of the conflict record from -413 ps has
  not ended.
* The store index unit is laid out as the store group at E = 1, because the
  group has no module for one index unit. Its parity trees take one engine.
* The layout SDC puts 100 ps of parent clock latency in each minimum input
  delay, because without it short input paths miss hold behind the clock tree.
* ``make synth`` is before placement with ideal clocks. Placement will
  change the buffer trees that the store group and window units need. A unit
  input load counts only in the parent's run, because a unit's own run gives
  its inputs no driving cell, and the tops are not repaired.
* Before layout, hold is not reported at unit inputs (one path delay limit,
  because OpenSTA does not finish with a delay per port) or timed between a
  decoder and its neighbours (port models have no hold arcs).
* The HD window holds 7.08 Mbit of SRAM for 2 Mbit of blocks, because exact
  correction counts and one-cycle commits need nine slots kept three times.
* The flip planes use 28% and the SD buffers 35% of each macro, because
  every RAM wrapper maps to ``fakeregfile_128x64``. Our models of it assume
  active-high enables, because the platform's model is the single-port one.
* The netlist test keeps the HD encoder, the syndrome store, engine array
  and window, the SD decoder buffers, output and schedule, and the decoder
  and SD engine shells in RTL, because Verilator needs about 20 kB per cell.
  No whole top has run as a netlist.
* The engine array shell (about 152,000 cells without its engines and
  records) and the SD output unit (140,103 cells) would fit the netlist test
  but have not been tried in it.
* In the netlist test ``DFFHQx4_ASAP7_75t_R`` is modeled from its Liberty
  function, because the platform model's timing-check table gives 2.5 times
  the C++. The run is two-state, so X is checked only by the unit reset
  check.
* ``make gls`` checks every netlist left in the synthesis work folder, so a
  unit over 270,000 cells left there by ``make synth`` (the default list has
  the HD encoder) is listed as not run and fails the target.
* The reset check resets each unit alone with idle inputs, so a reset under
  traffic and the decoder's reset flops are not checked at gate level. The
  SD engine stages, conflict record, window bank and band row have no
  control output to check.

Proofs and mutants
------------------

* The store proof (k-induction, depth 6, GF(2^4), M_MAX = 8, E = 2,
  T_MAX = 2) stops at a running sum of syndrome contributions, because every
  solver tried stalled on the recomputed syndrome, which is simulated only.
* The ingress, egress FIFO, block queue and beat slice proofs run at the
  smallest widths or depths that keep each unit's control, because at full
  width the induction of the ingress and the block queue did not end (test
  plan, Formal). Full sizes are simulated only.
* Mutant M45 is waived, because every build with it stops at the scheduler's
  engine-count check, so no test runs on it, and it is not equivalent.
* M21, M22, M31, M52, M20 and M08 change only a reset value or default that
  no port shows. SymbiYosys proves them equivalent from reset, because eqy
  starts registers from any value, and M52, M20 and M08 need lemmas to end.
* M21, M22 and M08 are equivalent only with outputs compared while valid
  (M08 also with ``i_pop`` within the valid heads and one shared bank read
  value), as their readers use them.
* ``make elab`` does not see a loop through the ports of the HD black boxes,
  because the flat HD top passed 9 GB.

Tests
-----

* A far-end restart in the same mode with older blocks in the window is
  tested in ``tb_msn_hd_scheduler`` and at the top level only, because
  ``tb_msn_hd_engine_array`` derives the predecessor flags from its own model
  and drains each chain before the next starts.
* ``tb_msn_hd_engine_array`` runs at 16 engines, because at 64 it needs more
  memory than CI has. The top-level decoder tests run it at 64.
* The conflict record, window plane and syndrome group are compiled per
  instance, because Verilator 5.052 compiles a parameterized hierarchical
  block again for every instance.
* ``sd_regs_reset_s2`` and ``sd_dec_4p35_s2`` run at 0 degrees (the first
  seed of ``sd_dec_4p35`` runs at 180). ``sd_lock`` and ``sd_tx_commit_edge``
  set their own line, so their second seeds change only the seed.
* The counter wrap at 2^64 is tested only in ``tb_msn_perf_mon``, by forcing
  two named registers, because the specification gives no preset.
* ``sd_rx_prbs_commit`` skips the words just before a change of
  ``PRBS_CHK_EN``, because the specification ties it to a frame boundary.
* ``sd_tx_srst`` does not check that the word of the first cycle after the
  reset arrives, because the looped-back receiver loses the first frames.
* ``sd_rst_pulse`` and ``sd_rst_por`` check the client words of the first
  frames after the release of ``i_rst_n`` on the transmit line only
  (``check_sd_tx.py``), because the looped-back receiver is hunting and
  never delivers them.
* ``check_sd_tx.py`` takes the payload count and ``remote_defect`` of each
  frame from the line and checks them against rules only (test plan, SD top
  level), because the model follows neither the fill of the ingress FIFO nor
  the cycle in which the receiver reaches sync.
* The crossing drop after a chain restart is reached at one timing only, in
  ``rx_mode_split_noisy``, because only a gap inside a header reaches it.
* A neighbour-pair flag cleared in error is caught only by the output
  check, because the syndrome checker skips pairs marked as not existing.
* A position recorded twice in one record is reached only in the engine
  array testbench, because it cannot occur in operation.
* The 64-engine rate tests run at 1e-4 to 5e-4, because the unpaired first
  block of a window can be uncorrectable at 1e-3 to 2e-3 at m = 512.
* The false-loss margin of ``RX_CFG.TOL`` = 6 at 2e-2 rests on the binomial
  estimate, because 50,000 frames cannot show it (test plan, Long run), and
  the SD build has no long run.
* The ``rx_mode_*`` tests place each ``IRQ_STATUS.RX_MODE_CHANGE`` within
  about a frame and skip one within a frame of ``RX_MODE_VALID`` rising,
  because the specification gives neither its cycle nor that case.
* A ``LATENCY`` read at a block's first word may return either block,
  because the specification does not give the cycle of the change.
* ``CNT_TX_FRAMES`` is exact only in ``tx_commit_frame`` and bounded
  elsewhere, because frames the builder started need not be on the line.
* At 64 engines the configuration limit is met exactly only at m = 320, so
  at the other m the set closest to the bound is tested.
* The register header test reads the RTL with regular expressions, so a
  restructure of ``msn_regs`` stops it with an error.
* Coverage leaves lines and branches unhit in ``msn_hd_window_out`` (case
  items that Verilator counts as unhit although they run),
  ``msn_rx_egress_slots``, ``msn_frame_sequencer``,
  ``msn_rx_egress_descramble`` and ``msn_sd_dec_schedule``.

Design
------

* A correct block is marked uncorrectable when its own header or the next
  one failed (about 8 in 10,000 at 5e-3), to avoid unmarked wrong blocks
  (design review, R4-1 and R4-5).
* The receive latency is fixed only on a line without gaps in a header,
  because block 0 of a period waits for its header decision.
* Three paths have no spare cycle, each guarded by an assertion: the fill of
  band 0 of the window output at 64 engines (``band_due_a``), the deframer's
  header decision before its block, and the first beat of an SD block, 9
  cycles after its frame start. The band bound script types in RTL constants,
  and in a full-rate burst the SD buffer is free one cycle before that beat.
* The window store has no read-modify-write forwarding and relies on the
  scheduler never touching a flip word twice in two cycles (asserted).
* The SD decoder assumes a block complete 24 cycles after the next frame
  start (``a_complete_at_tick``), which held in every SD test.
* ``msn_fec_sd`` holds a loss at the decoder until the previous block's last
  beat, because the decoder drops a block still arriving at a loss.
* The SD build takes the BIP-8 pairing from the deframer's chain flag and
  the HD build from the scheduler, so each build's pairing is tested alone.
* The SD scale factors were tuned on 24 to 40 blocks per setting and are not
  checked against a published curve.

CI and regression
-----------------

* ``.ci/run`` misses its two-core budget. It took 29 minutes on eight
  cores, but its 12,309 s of processor time need at least 103 minutes on
  two cores, more than 90, and close to CI's limit of 120. It was not run
  under ``taskset -c 0,1``, so its two-core time is not measured. The largest costs are the mutant rows (about 3,900 s),
  the top-level tests and the testbench builds (test plan, CI and
  regression).
* ``make test`` runs 52 HD and 12 SD top-level tests, chosen so that every
  feature and corner case runs and coverage is unchanged, because all 163 HD
  and 50 SD tests take about 16,000 s of simulation. The rest run in
  ``make regress`` (test plan, CI and regression).
* Every SD top-level test runs on two seeds in ``make regress`` only. CI
  runs the first seed.
* The targets over 100 frames at three error rates per mode (the
  ``dec_<m>_<t>_<rate>`` runs and ``sd_dec_*``) are measured in
  ``make regress``, because each takes one to six minutes. CI runs
  ``dec_256_4_6e3`` and the SD decoder testbench at three values of Eb/N0.
* The make targets ``regress``, ``test-dec-full``, ``longrun``,
  ``conflict-rules``, ``synth``, ``pnr`` and ``gls`` run outside CI because of
  their run time.
