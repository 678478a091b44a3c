Known issues
============

Each line is a feature not built yet, a missed target, a test that fails, or
a weakness found by a review, a probe or by reasoning. Tests listed here run
in ``make test`` and are named in ``dv/tests/known_failures.txt``, so their
failure does not fail the run.

Features not built yet
----------------------

* The SD build (``msn_fec_sd``) has no top level. The SD encoder and the
  Chase-Pyndiah engine exist with unit testbenches, and the decoder algorithm
  is specified bit for bit with its reference model, but the soft block
  buffers, the two-block schedule, the output buffer, the overrun rule and
  the SD top are not built. The shared units have not been run with the SD
  parameters.
* ``CNT_SD_OVERRUN`` is not driven, because the SD decoder is not built.
* The five decoder tests that need 64 engines (``dec_dr1_256_4``,
  ``dec_dr5_320_3`` with the stored-syndrome checker, ``dec_dr2_flight``,
  ``dec_dr2_same``, ``dec_miscorrect``) are in ``dv/tests/tests64.txt`` and
  run with ``make test64``, outside CI. They have not been run: the 64-engine
  testbench build was stopped twice by the memory limit while other builds
  ran, and it needs more than 5.5 GB in Verilator alone.
* The issue-rate tests of the full array (every mode at two passes with 64
  engines, the configuration limit at its boundary for every m, latency per
  mode against (W+1) T + 256) are not written.
* No top-level test runs PRBS31 end to end through the checker, and no test
  sets ``WINDOW`` to 8 at the top level.
* ``make coverage`` and ``make formal`` do not exist yet. They join once every
  unit runs at the top level.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``dec_dr10_slip``
     - The client words match the model, but ``CNT_BIP_ERR`` reads 19
       against 14 from the model after the slip. Whether the RTL or the
       model is wrong has not been settled by the specification yet.
   * - ``dec_srst``
     - After the RX soft reset the first block (mfi 16) differs from the
       model: the RTL gives other words, marked with ``o_rx_tuser``, and one
       client word more in all. Not analysed yet.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 34 rows. Two window rows (M12, M26) left it
because their lines are gone after the window was rebanked, and six rows
(M31 to M36) were drawn over every unit, the decoder units and the PRBS31
checker included. Rows whose lines only moved keep their text with the new
line number. Five rows survive, and each changes a reset value or a default
that no port can show.

* M21 and M22 (deframer) are waived as equivalent, with the reason in the
  table.
* M08 (ingress ``fetch_first_r``), M20 (aligner ``check_en_r2``) and M31
  (PRBS31 checker ``check_enable_r``) are equivalent by argument (M08 and M20
  also by a lockstep simulation of the original against the mutant), but not
  proved with eqy. They are listed here and in the table's resolution column
  and do not fail the run.

Weaknesses
----------

* ``make elab`` elaborates the HD top with 16 engines (10 GB, 5 minutes).
  With 64 engines it passed 9 GB before ``opt_expr`` ended. The engine count
  repeats one structure, but the product size is elaborated only per unit in
  ``make synth``, and there the engine array, the window and the syndrome
  store did not finish either (20 minutes of elaboration, 8 GB in mapping).
  The full-size design has not been synthesized or timed.
* The 16-engine testbench build takes about 11 minutes at eight jobs. The
  window's 2,048 flip banks, the syndrome store, the conflict records and the
  encoder make up most of the generated code.
* The reset ``RX_PASSES`` (2, 2, 3, 3, 4) is above the configuration limit
  at E = 16 for every m below 512, so the 16-engine top-level tests cut every
  period short. The specification defines the cut and the model follows it,
  but these runs say little about correction strength.
* A mode change on a line with gaps, when the first beat of the new mode
  arrives later than about c(n) + 44, is not handled: the old window's next
  output may start. The assertion ``a_switch_before_output`` in the
  scheduler fires in that case. A fix needs the new mode from the deframer's
  header decode.
* Crossings into a pair entry cleared by a chain restart are dropped at the
  store for L_D + 2 cycles. No directed test covers it.
* ``CNT_LOF_FRAMES`` follows the rule in the specification, but the decoder
  model does not predict it, so ``dec_dr10_slip`` prints it without a check.
* ``LATENCY`` relies on the egress giving the payload count one cycle after
  ``o_block_out``.
* When t rises at one m and W + 1 or more new frames pass without two
  adjacent decoded headers, the new-mode blocks that leave the window before
  the switch are read in the old layout. A t = 3 or t = 4 codeword is also a
  t = 2 codeword, so such a block can leave as a clean old-mode block with
  wrong words and no ``o_rx_tuser``. The specification allows this outcome.
* The stored-syndrome checker stops comparing a neighbour pair when a commit
  marks it as not existing, so a flag cleared in error is caught only by the
  output comparison with the model.
* The window output lead per m assumes the scheduler's slot order, and at
  m = 320 the output takes 77 of the 80 cycles of a period. ``band_due_a``
  fires if a band is late.
* The window store has no read-modify-write forwarding. It relies on the
  scheduler never touching one flip word twice within two cycles.
* The deframer's header decision has no spare cycle before the block starts
  (guarded by an assertion), and a loss that arrives after that decision
  still lets the block through.
* The long run covers 50,000 frames, far too few to show a false-loss
  interval like the one in DR-12 (the test plan, Long run, gives the rates),
  so the margin of ``RX_CFG.TOL`` = 6 at 2e-2 rests on the binomial estimate.
* The ASAP7 ``fakeregfile_128x64`` Verilog model in the platform is the
  single-port one, and the polarity of its enables is assumed active high.
* The frame builder passed its unit test on only about six SD frames.
* The SD engine is about 483,000 generic cells (16 would be about 7.7 M), and
  it reaches 13 decodes per cycle with 16 engines only if the buffers return
  a line to the engines within 5 cycles of its write. The buffers are not
  designed yet. The SD scale factors were tuned on 24 to 40 blocks per
  setting and are not checked against a published curve.
* The register header test reads the RTL constants with regular expressions,
  so a restructure of ``msn_regs`` stops it with an error.
* The encoder's stall enable reaches 59,017 flops with 839 ps of slack before
  placement. Wire delay will take part of it.
