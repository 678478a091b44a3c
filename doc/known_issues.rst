Known issues
============

Each line is a feature not built yet, a missed target, a test that fails, or
a weakness found by a review, a probe or by reasoning. Tests listed here run
in ``make test`` and are named in ``dv/tests/known_failures.txt``, so their
failure does not fail the run.

Features not built yet
----------------------

* The HD decoder is not in the receive path. The engine, the engine array
  with the per-decode conflict arbitration, the window store and the
  syndrome store exist with unit testbenches, and the reference model of the
  whole decoder (``dv/model/msn_hd_decoder_model.py``) with its checker
  ``check_dec.py`` is written, but the scheduler and the decoder wrapper are
  not finished. Blocks reach the egress as received, so errors on the line
  reach the client and ``o_rx_tuser`` is never set.
* The decoder tests of 100 frames at three error rates per mode, the DR-1,
  DR-2, DR-5 and DR-10 cases at the top level and the E = 64 runs are not in
  ``dv/tests/tests.txt`` yet, because they need the decoder in the path.
* The SD build (``msn_fec_sd``), its encoder and its decoder are not built.
* The PRBS31 checker is not built. ``CNT_PRBS_ERR`` reads 0.
* The ``LATENCY`` register reads 0, and ``CNT_CORR_ONES``, ``CNT_CORR_ZEROS``,
  ``CNT_UNCORR``, ``CNT_LOF_FRAMES``, ``CNT_DECODE_DROP`` and
  ``CNT_SD_OVERRUN`` are not driven.
* ``STATUS.RX_CFG_WAIT`` is tied low and the receive set applies at the next
  receive frame start, because the W-change wait belongs to the scheduler.
* ``make coverage`` and ``make formal`` do not exist yet. They join once every
  unit runs at the top level.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``rx_latency``
     - Fixed latency is a property of the HD decoder output timing, which is
       not built. Without it the latency varies by a cycle with the slot
       positions, and ``LATENCY`` reads 0.
   * - ``rx_loopback_ber``
     - Line errors are not corrected and not marked without the decoder.
   * - ``rx_loopback_slip``
     - The blocks damaged by the slip are not marked without the decoder.

Mutants
-------

``make mutants`` ran the 30 drawn faults of ``dv/mutants/mutants.tsv``: 26
were caught by their tests and four survived. Each survivor changes a reset
value or a default that no port can show.

* M21 and M22 (deframer) are waived as equivalent, with the reason in the
  table.
* M08 (ingress ``fetch_first_r``) and M20 (aligner ``check_en_r2``) are
  equivalent by argument and by a lockstep simulation of the original against
  the mutant, but not proved with eqy. They are listed here and in the
  table's resolution column and do not fail the run.

Weaknesses
----------

* A top-level testbench build with a trial decoder in the path took more
  than 20 minutes in Verilator at two jobs, most of it in the syndrome
  store's index units. The syndrome store also does not finish Yosys
  elaboration at full size (20 minutes at E = 16 without an end). Both must
  come down before the decoder joins ``make test`` and ``make elab``.
* The reset ``RX_PASSES`` (2, 2, 3, 3, 4) is above the configuration limit
  at E = 16 for m = 256, so a build with 16 engines at full line rate cuts
  every period short. The specification defines the cut, and the model
  follows it, but such runs say little about correction strength.

* The syndrome store keeps one pair entry per block slot. The oldest
  complete block's own pair is cleared when the next block starts to arrive,
  before that block's output starts, so the uncorrectable check as specified
  needs one more pair entry (W + 2) or an earlier sample point. This must be
  settled when the scheduler is built.
* The syndrome store's procedural loops need a raised ``--unroll-limit`` in
  Yosys ``read_slang`` before it joins ``make elab``.
* If fewer than two drain headers decode and the new mode keeps the same m,
  the receiver keeps the old mode and reports a header error on every frame
  until sync is lost. A rule that accepts a new mode from consecutive decoded
  chain-start headers is needed in the specification.
* The window store's output at m = 320, W = 5, 4 passes takes 77 of the 80
  cycles of a period with a fixed start offset. There is no analytic bound,
  and a start jitter of 5 cycles overran the period in its unit test.
* The window store has no read-modify-write forwarding. It relies on the
  scheduler never touching one flip word twice within two cycles.
* The deframer's header decision has no spare cycle before the block starts
  (guarded by an assertion), and a loss that arrives after that decision
  still lets the block through.
* The long run covers 50,000 frames, far too few to show a false-loss
  interval like the one in DR-12 (the test plan, Long run, gives the rates),
  so the margin of ``RX_CFG.TOL`` = 6 at 2e-2 rests on the binomial estimate.
* Nothing has been synthesized with the OpenROAD flow. Timing at 450 MHz is
  estimated per unit from Yosys logic depth or small ABC runs only. The
  encoder's stall fans out to about 59,000 flop enables, and its 40 row
  constants each drive 512 gates.
* The ASAP7 ``fakeregfile_128x64`` Verilog model in the platform is the
  single-port one, and the polarity of its enables is assumed active high.
* The frame builder passed its unit test on only about six SD frames.
