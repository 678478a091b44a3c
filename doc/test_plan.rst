Test plan
=========

We verify the block at two levels. Unit testbenches check the hardest units
on their own with behavioural references written in the testbench. Top-level
tests drive ``msn_fec_hd`` and ``msn_fec_sd`` through a client model, a DSP
line model and an APB master, and a Python model written from the
specification checks what comes out. Expected values come from that model or
from the galois package, never from the design.

All tests are self-checking, use fixed seeds, run with assertions on and start
from a random initial state (``+verilator+rand+reset+2``). Every testbench has
a cycle watchdog that fails the test. ``make test`` runs the model self-tests,
the unit tests and the top-level tests of the CI lists. ``make regress`` runs
every top-level test of both builds outside CI (see CI and regression). Every
HD top-level test runs on one testbench build with the product's 64 engines. A
test that relies on the engine count carries ``+engines=64``, and the
testbench stops it on a build with another count. ``make test-dec-full`` runs
the rest of the decoder error rates on the same build, outside CI.

The block takes a reset of any length, down to one cycle. Concurrent
assertions are disabled only in the cycles in which their reset is asserted,
so an assertion that reads the state of earlier cycles (``$past``,
``$stable``, ``$rose``, ``$fell``) also requires each cycle it reads to be out
of reset. Otherwise a one-cycle reset would compare state from before the
reset with reset values. A unit that takes a registered copy of the block
reset sees the port reset a cycle late, so the transmit ingress checks the
client's hold of a waiting word a cycle late, where its disable covers the
cycle in which the client is reset at the port.

In ``make test`` the HD top-level testbench needs about 2 GB and about
four minutes of Verilator time on one core to build, before its C++ compile.
It verilates the HD engine once as a hierarchical block
(``rtl/msn_hd_sim.vlt``) for its 64 instances, and the SD testbenches
verilate the SD engine once in the same way (``rtl/msn_sd_sim.vlt``). These
builds verilate without ``--build`` and run the generated makefile
afterwards, because Verilator 5.052 gives the two outputs of a hierarchical
block one make rule, so a parallel build could verilate the block twice at
once. ``make elab`` needs about 5 GB for the HD top.

Reference model
---------------

``dv/model/msn_model.py`` is the transaction-level model: header code, mode
table, scrambler, sigma-delta slot map, overhead, BIP-8, PRBS31, staircase and
product-code encoders, line packing, the channel (rotation, binary-symmetric
errors, bit slip, offset) and the receive alignment and extraction.
``dv/model/test_model.py`` checks it, and the BCH encoders against galois for
every m and t.

* ``check_tx.py`` rebuilds every transmitted frame from its header fields,
  its payload count and the client words the testbench sent, and compares
  every bit. It checks the multiframe sequence, chain starts, drains, the
  payload count limits, that no client word is lost or duplicated, and the
  syndrome of every component with galois.
* ``gen_cases.py`` writes receive stimulus and the expected client output
  into ``dv/tests/cases/`` (small cases, committed) and into the build folder
  (large cases, made at test time). Every case runs on for W + 1 frames after
  its last checked block, so that the window outputs it.
* ``msn_hd_decoder_model.py`` is the decoder model: window, schedule,
  engines, commits, the conflict record, output time and the counters.
  ``check_dec.py`` replays the receive line dump of a test (``+rx_dump``)
  through it and compares every client word, ``o_rx_tuser``, the counters
  read over APB at the end, and that every block's first word leaves at the
  same delay after its output start (per mode and first data slot). It checks
  every decode that the model makes against galois and prints the decode drop
  rate (drops over decodes, DR-11).

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - What it checks
   * - ``tb_msn_regs``
     - reset values of every register in the HD and SD builds, access types,
       strobes, ``o_pslverr``, shadow, commit and apply, every row of the
       software-meets-hardware table, an access in the first cycle after reset
   * - ``tb_msn_perf_mon``
     - random increments against a 64-bit reference, carries across the
       32-bit halves, snapshot in the cycle of an increment, wrap at 2^64
       (the specification gives no preset, so both halves of every counter
       are forced just below 2^64 with the unit's assertions off for those
       cycles)
   * - ``tb_msn_tx_ingress``
     - order, no loss or duplication with random pops of 0 to 2 words, the
       ``o_tx_tready`` threshold, soft reset in mid-traffic and a beat in the
       first cycle after it, five resets of exactly one cycle in mid-traffic
       in which the client drops its word a cycle ahead of the ingress, as at
       the top (the first with the FIFO full and a word waiting), and a
       one-cycle reset of both
   * - ``tb_msn_frame_builder``
     - header codewords, descrambled overhead fields, sigma-delta slots,
       PRBS31, drains and a commit held by a drain, resets in mid-traffic,
       among them block and soft resets of exactly one cycle with a set
       pending
   * - ``tb_msn_hd_encoder``
     - zero syndrome of every component in all 15 modes over chains of blocks,
       under random stalls and a soft reset
   * - ``tb_msn_tx_gearbox``
     - line bits equal the beat bits, underrun pulses, soft reset, at 1,280
       and 640 bits
   * - ``tb_msn_rx_aligner``
     - lock from every rotation and word-boundary offset, lock time, the
       straddling word at 270 degrees, loss on the fifth bad word and not the
       fourth, tolerance, slip, gaps, soft reset, length update, hunt after a
       failed presync or a loss taking only alignment words that start in the
       next word
   * - ``tb_msn_rx_deframer``
     - frame positions for every m, header errors with three and four bit
       errors, prediction, LOM, drain and mode switch, loss
   * - ``tb_msn_rx_egress``
     - extraction for every mode with random counts, BIP-8 errors,
       ``o_rx_tuser``, soft reset in mid-traffic, a block reset of exactly one
       cycle in mid-traffic in both builds with the next block in the first
       cycle after it
   * - ``tb_msn_hd_engine``
     - exact correction of 0 to t errors for every m and t, t+1 and t+2
       errors against a behavioural Berlekamp-Massey reference, the parity
       bit, edge positions, the zero column, one issue per cycle, a reset of
       exactly one cycle in a back-to-back stream
   * - ``tb_msn_hd_engine_array``
     - 16 engines with the real syndrome store, against a bit-level window
       model in the testbench: random chains in all five m, pass and random
       slot orders, the DR-2 row and column claim in neighbouring slots and
       in the same-cycle read, the DR-1 repeat, the drop on more than two
       recorded positions, the pair-1 discard, the zero half, flush; reports
       the drop rate (DR-11). It stays at 16 engines because its build at 64,
       with the syndrome store it contains, needs more memory than CI can
       give it. The top-level decoder tests run the
       array at 64 engines.
   * - ``tb_msn_hd_window``
     - flips in every tile of both planes and every band position, output
       against a bit-level window model in the testbench, and the bank-port
       assertion under the commit patterns of the worst legal configuration
       of every m at their zero-slack start phases, a reset of exactly one
       cycle with an output, commits and band fills in flight. It runs at 64
       engines and again at 16
   * - ``tb_msn_hd_syndrome_store``
     - the stored-syndrome invariant in every cycle at 16 engines under
       random ingest and commits, against a window model in the testbench,
       restart crossings dropped in every cycle of the span, and unused flips
       that carry a nonzero element
   * - ``tb_msn_hd_scheduler``
     - slot, sweep and pass order, truncation, pair existence, neighbour
       entries after a chain restart in the same mode, flywheel at loss, mode
       change, output start at the fixed offset and the block's line arrival
       time at 64 engines, against a model in the testbench
   * - ``tb_msn_rx_latency``
     - the ``LATENCY`` value from the line arrival of a block to its first
       client word
   * - ``tb_msn_prbs_checker``
     - lock, exact error counts (single bits, bursts, several per word),
       loss of lock after 64 errored words and relock, gaps, resets (two of
       exactly one cycle, one with a loss of lock in flight), against a
       bit-serial PRBS31 reference
   * - ``tb_msn_sd_encoder``
     - product-code beats against vectors from the model, every row and
       column syndrome zero, gaps, output stalls, resets in mid-block
   * - ``tb_msn_sd_engine``
     - every output bit and the latency of 1,794 lines decoded by the SD
       model (real blocks at five channel qualities in all six
       half-iterations, ties, lines where no pattern decodes), gaps, resets
   * - ``tb_msn_sd_decoder``
     - 58 blocks per seed from the soft channel at Eb/N0 of 6.0, 4.5 and
       3.5 dB, decoded output, uncorrectable flag and correction counts
       against ``decode_block`` of the model, the fixed latency of every
       block, frames 124 cycles apart and at the 126.7-cycle pace with gaps
       inside a block, one overrun, a loss inside a block and relock, and an
       RX soft reset under traffic, seeds 1 to 3

Top-level tests
---------------

The tests are listed in ``dv/tests/tests.txt``, which CI runs, and in
``dv/tests/tests_regress.txt``, which only ``make regress`` runs. Transmit
tests are checked after the run by ``check_tx.py``. Both top-level
testbenches assert the port rule of a block reset (interface specification,
Ports, Resets) in every test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``regs_reset``
     - register reset values through the top, ``o_pslverr``, an APB read that
       starts in the first cycle after ``i_rst_n``
   * - ``tx_modes``
     - frames in all 15 HD modes, bit for bit against the model
   * - ``tx_rate_<m>_<t>``
     - 400 Gb/s client rate over 20 back-to-back frames in each mode, with no
       ingress overflow and no line underrun
   * - ``tx_stall``
     - 500-cycle DSP ready stall at m = 512; every payload count stays within
       C_max (DR-9)
   * - ``tx_srst``
     - transmit soft reset in mid-traffic, an APB access and a client beat in
       the first cycle after it, restart with a chain-start frame
   * - ``tx_backpressure``
     - random client gaps, a mode change with a drain, a commit during the
       drain (R2-5)
   * - ``tx_prbs``
     - PRBS31 payload with C = C_max
   * - ``rx_loopback*``
     - transmit looped through the DSP model into the receiver: client words
       in order with none lost or duplicated, with rotation and offset, with
       line errors, with a bit slip
   * - ``rx_lock_*``
     - lock from each rotation and a spread of offsets, lock time within three
       frames
   * - ``rx_srst``
     - receive soft reset twice in mid-traffic on a locked loopback (m = 384,
       90 degrees): no client word while it is held, the transmit line and
       ``o_tx_tready`` undisturbed (checked by ``check_tx.py``), an APB access
       and a client beat in the first cycle after each release (a read of
       ``STATUS`` after one, a write of ``IRQ_STATUS`` after the other),
       relock, and delivery in order with none duplicated and one gap per
       reset. The 64 compared words after each release must arrive within a
       limit counted from the first whole alignment word after it: three
       frames of lock time, one frame for a straddled presync word, the
       blocks that carry the words at 400 Gb/s within the mode's count limit,
       and the (W+1) T + 256 latency of the block after them
       (``rx_srst_256_4`` runs it at m = 256 in the regression)
   * - ``rx_case_*``
     - model-generated line streams played into the receiver: clean frames,
       the alignment word straddling two words under 270 degrees, start
       offsets at the word boundaries, loss after five bad words and not four,
       header errors, bit slip; the cases without a loss are also checked by
       ``check_dec.py``. A header error marks its own block and, when the
       frame pairs with the one before it, that block as well
   * - ``rx_mode_lost_countdown``
     - t changes at m = 320 with seven of the eight drain headers corrupted,
       then back with all drain headers and the first new header corrupted;
       the receiver switches by the recovery rules of the specification, and
       the words, ``RX_MODE`` and the counters match the receive model
       (``gen_mode_cases.py``). In this and every other ``rx_mode_*`` case
       ``STATUS`` and ``IRQ_STATUS`` are read every few cycles and
       ``RX_MODE_CHANGE`` is cleared whenever it is set. It must be set
       exactly once per switch of the model, each time after the first line
       word of the first frame of the new mode and before the header
       decision (D_H) of the frame after it, with ``RX_MODE`` then reading
       the new mode
   * - ``rx_mode_gap``
     - t changes from 2 to 4 at m = 320 with 80 idle line cycles after the
       header of the first t = 4 frame, so its first beat arrives late; the
       window switches from the header decision and the words match the
       receive model
   * - ``rx_latency*``
     - the same latency for every frame of a mode (per first data slot), at
       most (W + 1) T + 256, and ``LATENCY`` equal to the measured value
       (DR-13), at m = 512, t = 2 and m = 256, t = 4. The client offers
       400 Gb/s, and the frames must carry it with ``o_tx_tready`` never low,
       no line underrun and every word delivered without ``o_rx_tuser``
   * - ``rx_cfg_limit_<m>``
     - the legal set closest to the limit of m is committed before sync and
       carries a clean loopback, and the sets one pass and one block above it
       are rejected under traffic, followed by sets that meet the inequality
       of the limit but not its ranges (W of 0, 4 and 9 with one pass at
       every m, and no pass at the test's m or at one other m):
       ``RX_CFG_REJECTED``, nothing pending or waiting, the active set
       unchanged over two frames, and every client word delivered without
       ``o_rx_tuser``. Sets rejected before sync are covered by
       ``rx_cfg_early``
   * - ``irq``
     - every interrupt source that a correct block can raise, except
       ``RX_CFG_APPLIED`` (``irq_64``), the PRBS bits, ``TX_UNDERRUN`` and
       ``SD_OVERRUN``, is set while masked, drives ``o_irq`` once enabled
       alone or among the others, survives a clear of the other bits and a
       write without the strobe of its byte, and clears. ``o_irq`` is compared
       with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at every read. LOM comes from
       deleting exactly one frame on the line, HDR_ERROR and UNCORRECTABLE
       from one-frame bursts at 0.1, LOF from a burst at 0.5
   * - ``cnt_snapshot``
     - 24 snapshots under traffic in both directions: both halves of every
       counter read the same twice while the live counters move, no counter
       goes down, and the word counts move between snapshots. The high halves
       stay 0 in a run this short, so the carry is left to
       ``tb_msn_perf_mon``
   * - ``tx_commit_frame``
     - 16 commits of ``TX_OH_USER`` under traffic, each followed by a
       snapshot whose access phase is two cycles after the commit's. That
       snapshot counts exactly the frames that keep the old set, so
       ``CNT_TX_FRAMES`` is compared exactly: frame N (the count) carries the
       new value and frame N - 1 the old one. A commit during a drain reaches
       the second frame of the new mode, and the drain frames and the first
       new frame carry the value committed with the mode
   * - ``rst_loopback``
     - ``i_rst_n`` in mid-frame on a locked loopback with traffic both ways,
       an APB read and a client beat in the first cycles after it, relock in
       the reset mode and delivery of every later word
   * - ``rst_pulse``
     - ``i_rst_n`` low in exactly one cycle, W + 3 frames into a locked
       m = 256, t = 2 loopback at W = 7, with the client always valid and the
       line always ready. An APB write has its setup phase in the reset
       cycle, so its access phase and a client word are both attempted in the
       first cycle after the release. Both must complete in the second cycle
       after the release. The new chain runs in the reset mode (m = 512,
       t = 2), and its relock, words, ``o_rx_tuser`` and counters are checked
       against the decoder model from the dump taken at the release

Decoder tests
-------------

Each decoder test dumps the receive line and is checked by ``check_dec.py``.
Error tests run with ``+rx_model_only``, so the model is the only check of the
output.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``dec_<m>_<t>_<rate>``
     - 100 frames in every HD mode at the product configuration (E = 64,
       W = 7, two passes) at the three bit error rates below: words,
       ``o_rx_tuser`` and every counter against the model. The runs at the
       lowest rate also keep the testbench scoreboard on. ``LATENCY`` is read
       about twice a frame, and every read must equal the latency measured
       for the last block output before it (or the block before that, when
       the read meets an update) and, on a line without gaps, stay within
       (W + 1) T + 256. The other decoder runs of ``rx_loopback`` read it in
       the same way
   * - ``dec_dr1_256_4``
     - m = 256, W = 5, 3 passes at E = 64 with line errors (DR-1)
   * - ``dec_dr5_320_3``
     - m = 320, W = 5, 4 passes at E = 64 with line errors, and the
       stored-syndrome invariant checked against the window data at every
       block and commit (``+synd_check``, DR-5)
   * - ``dec_dr2_flight``, ``dec_dr2_same``
     - a decode of one pair and a decode of the crossing pair claim the same
       bit while both are in flight, and in the case where the read falls in
       the cycle of the other decode's commit; the bit flips once, and the
       later decode commits only its other positions (DR-2, R5-1, E = 64).
       ``dec_dr2_flight`` also has a decode whose recorded position is not
       its own, which is dropped
   * - ``dec_miscorrect``
     - a pair 1 decode miscorrects a bit of the outgoing block; the flip is
       discarded and the decode's other flips commit (E = 64)
   * - ``dec_dr10_slip``
     - bit slip with blocks in the window: blocks before the slip leave at
       the normal delay and no pair spans the gap (DR-10), with
       ``CNT_LOF_FRAMES`` against the model
   * - ``rx_mode_t_rise``
     - t rises from 2 to 4 at m = 320 with the drain headers and the first
       new headers corrupted: every new-mode block that leaves before the
       switch carries ``o_rx_tuser`` and counts in ``CNT_UNCORR`` (R4-1)
   * - ``rx_mode_split_header``
     - the first header of a new mode is split over two line words with a
       long gap between them: the old window ends as specified and no
       output starts before the header decision (R4-2)
   * - ``rx_mode_split_noisy``
     - the frame plan of ``rx_mode_split_header`` with binary-symmetric
       errors at 3e-3 in every block, none in the headers, and a gap of 70
       cycles inside the header. The period of the last old block starts at
       c(n) + D_P and issues until the header decision, and its dropped
       decodes count in ``CNT_DECODE_DROP``. Row flips of the last old block
       commit just after the first beat of the new block and reach
       ``cp_restart_crossing_drop``. Words, ``o_rx_tuser`` and every receive
       counter against the decoder model
   * - ``rx_mode_lost_noisy``
     - the frame plan of ``rx_mode_lost_countdown`` (t from 2 to 4 at
       m = 320 with one drain header left, then back with every drain
       header and the first new header lost) with binary-symmetric errors
       at 1e-3 in every block and none in the headers, so the engines
       correct across both switches. Words, ``o_rx_tuser``, ``RX_MODE`` and
       every receive counter against the decoder model
   * - ``rx_case_loss_block``
     - a loss declared at a frame: that frame delivers no block and the
       block before it is delivered whole (R4-3)
   * - ``rx_mode_restart_hdr_err``, ``rx_mode_restart_hdr_dec``
     - a far-end restart from t = 2 into t = 4 at m = 320 without a drain,
       whose first header has four errors, so its block pairs with the last
       t = 2 block in the t = 2 layout. Errors in that first new block are
       placed so that the decodes of the wrong pair flip six bits in one row
       of the old block, a codeword of its row component, and leave every
       syndrome of both pairs zero. The new headers then decode only in every
       other frame, so the switch comes after the old block has left. The
       old block must carry ``o_rx_tuser`` because the frame after it had a
       header error and pairs with it; without that rule it would leave
       wrong and unmarked. Words, ``o_rx_tuser``, ``RX_MODE_CHANGE`` and the
       counters against the decoder model, and every unmarked word against
       the words sent (``check_dec.py --unmarked-sent``). In
       ``rx_mode_restart_hdr_dec`` the first new header decodes, with
       ``chain_start`` and the other mode, which is a header error as well
   * - ``rx_hdr_predict``
     - m = 256, t = 4 with block errors at 6e-3 in nine consecutive frames
       and four errors in the header of the middle one. The frame keeps its
       predicted index, so its block pairs on both sides, and the case is
       only written when the model corrects every error of that block, part
       of them by its own rows and part by the columns of the next pair. The
       block and the block before it leave marked (R2-1, R4-1, R4-5). Words,
       ``o_rx_tuser`` and counters against the decoder model
   * - ``rx_restart_256``, ``rx_restart_256_noisy``, ``rx_restart_320``,
       ``rx_restart_320_noisy``
     - the receiver locks at t = 2 and W = 7, and six (m = 256) or five
       (m = 320) frames after the lock frame the far end restarts in the same
       mode at a frame boundary, with the window full of old blocks. The new
       chain starts with index 0 and ``chain_start``, and its first block is
       encoded against the all-zero predecessor. Index 0 and index 1 both
       count in ``CNT_LOM``, the first new block pairs with the all-zero
       block, and the second starts a new pairing. Clean line, and block
       errors at 1e-3 (m = 256) or 8e-4 (m = 320) with most blocks
       corrected. Words, ``o_rx_tuser`` and every counter against the
       decoder model, and every unmarked word against the words sent
   * - ``rx_chain_start_rows``
     - a countdown from t = 3 to t = 2 at m = 256, with three errors in
       column 5 of the first t = 2 block, at rows 10, 20 and 30. The block
       has ``chain_start``, and its t = 2 column component cannot correct
       three errors, so only the rows of its pair with the all-zero
       predecessor can. The block must leave unmarked with the words sent
       (R2-3), with ``RX_MODE_CHANGE`` watched as in the ``rx_mode_*`` cases
   * - ``rx_relock_shorter``
     - m = 512 at W = 7 with traffic, then a far-end restart at m = 256
       without a drain. The aligner loses frame on the fifth bad word and
       relocks at m = 256 while the old blocks flywheel out. The 24 blocks
       that arrive before the last old block has left are skipped, and
       ``CNT_LOF_FRAMES`` counts the flywheel periods without a block. Every
       m = 512 traffic block must leave unmarked with its words (R2-4).
       Words, marks and every counter against the decoder model
   * - ``rx_mode_loop_512_256``
     - the transmitter changes from m = 512 to m = 256 (t = 2) with the drain
       countdown under 400 Gb/s of traffic, looped back with errors at 1e-4.
       The receiver must switch once, on the agreeing countdown headers,
       with ``RX_MODE_CHANGE`` set after the first line word of the first
       new frame and before the header decision of the frame after it, and
       without a loss. The client is held for at most the drain plus one
       new frame. The scoreboard and the decoder model check every word,
       mark and counter and the ``LATENCY`` reads (DR-7), and
       ``check_tx.py`` the transmitted drain
   * - ``rx_cfg_traffic``
     - receive sets committed while frames flow: a set with the same W
       takes effect at the next frame start, a W change waits for an empty
       window with ``STATUS.RX_CFG_WAIT`` set and the old set active
   * - ``tx_commit_edge``
     - transmit commits one cycle before, in and one cycle after the cycle
       of a frame boundary, each against the frame it must reach
   * - ``dec_srst``
     - a burst of line errors at 2e-2 makes blocks uncorrectable, and
       ``RX_SRST`` is written while their words come out; an APB read and a
       client beat in the first cycle after the release; the dump restarts at
       the release and the model checks everything after it

Error rates of the decoder runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

W = 7 with two passes is legal for every m at E = 64 (m = 256 needs 2 x 6 x
1,280 = 15,360 decodes per period against 16,384), so all 15 modes run at
the product configuration. Each run is a loopback at 400 Gb/s with
binary-symmetric errors from the first line bit, 100 frames with data after
lock and the flush frames after them. We chose the rates with the decoder
model on lines built the same way by ``msn_model`` (about 120 frames, model
seeds of our own).

* The lowest rate leaves no block uncorrectable, the first blocks after lock
  included. The first block of a window has no pair with its predecessor, so
  its rows are never decoded and each of its columns is protected by one
  component alone. It fails when one of its m column halves holds more than
  t errors, which has a probability of about m P(X > t) for X Poisson with
  mean m p. We kept that at 1% or below (m = 512 at 1e-4 for t = 2 and at
  3e-4 for t = 3 come closest) and checked each lowest rate on eight model
  lines. These runs also keep the testbench scoreboard on, so a word that
  differs from the word sent, an uncorrectable block, a tuser word, a header
  error or a loss of frame fails them even where the model agrees.
* The middle rate is about half the rate at which blocks in steady state
  start to fail. On the model lines only the first two blocks after lock are
  uncorrectable, sometimes the third, and the output carries no bit error.
  The first two carry no payload, because the client starts after lock.
* The highest rate lies just above the correction limit. Most blocks in
  steady state are uncorrectable, but the engines still correct and the
  conflict rule drops hundreds to thousands of decodes. Rates far above the
  limit, where nearly every decode fails, exercise less.

The table gives the model's figures on these lines: the uncorrectable
blocks over all lines of a rate (eight at the lowest rate, two to four
otherwise), and the output bit errors, which are zero on every line at the
two lower rates and are given for one line at the highest. Output bit errors
are counted on the client words against the words sent, following the word
index when a wrong payload count shifts the words. ``check_dec.py`` prints
the same figure for every run, with the model's counters for that run's own
line. The 30 runs of ``make test-dec-full`` passed on the design in their
last run. At the lowest rates no block was uncorrectable and no output bit
was in error. At the highest rates 16 to 104 blocks were uncorrectable
(``dec_448_3_5e3`` had the fewest), in the design and in the model of each
run's own line alike.

==================  ======  ====================  =================
Test                Rate    Uncorrectable blocks  Output bit errors
==================  ======  ====================  =================
``dec_256_2_2e4``   2e-4    0                     0
``dec_256_2_2e3``   2e-3    2                     0
``dec_256_2_5e3``   5e-3    104 to 114            502
``dec_256_3_6e4``   6e-4    0                     0
``dec_256_3_4e3``   4e-3    2                     0
``dec_256_3_8e3``   8e-3    23 to 43              20
``dec_256_4_1e3``   1e-3    0                     0
``dec_256_4_6e3``   6e-3    2 to 3                0
``dec_256_4_12e3``  1.2e-2  113 to 114            2,134
``dec_320_2_1e4``   1e-4    0                     0
``dec_320_2_15e4``  1.5e-3  2                     0
``dec_320_2_4e3``   4e-3    92 to 104             399
``dec_320_3_5e4``   5e-4    0                     0
``dec_320_3_3e3``   3e-3    2                     0
``dec_320_3_7e3``   7e-3    92 to 110             351
``dec_320_4_1e3``   1e-3    0                     0
``dec_320_4_5e3``   5e-3    2                     0
``dec_320_4_1e2``   1e-2    108 to 115            15,578
``dec_384_2_1e4``   1e-4    0                     0
``dec_384_2_1e3``   1e-3    2 to 3                0
``dec_384_2_4e3``   4e-3    115                   18,307
``dec_384_3_4e4``   4e-4    0                     0
``dec_384_3_3e3``   3e-3    2                     0
``dec_384_3_6e3``   6e-3    83 to 96              882
``dec_384_4_8e4``   8e-4    0                     0
``dec_384_4_5e3``   5e-3    2                     0
``dec_384_4_9e3``   9e-3    115                   77,650
``dec_448_2_1e4``   1e-4    0                     0
``dec_448_2_1e3``   1e-3    2                     0
``dec_448_2_3e3``   3e-3    104 to 106            1,947
``dec_448_3_3e4``   3e-4    0                     0
``dec_448_3_2e3``   2e-3    2                     0
``dec_448_3_5e3``   5e-3    18 to 32              206
``dec_448_4_6e4``   6e-4    0                     0
``dec_448_4_4e3``   4e-3    2                     0
``dec_448_4_8e3``   8e-3    115                   88,204
``dec_512_2_1e4``   1e-4    0                     0
``dec_512_2_1e3``   1e-3    2 to 3                0
``dec_512_2_3e3``   3e-3    115                   32,198
``dec_512_3_3e4``   3e-4    0                     0
``dec_512_3_2e3``   2e-3    2                     0
``dec_512_3_5e3``   5e-3    115                   66,064
``dec_512_4_5e4``   5e-4    0                     0
``dec_512_4_3e3``   3e-3    2                     0
``dec_512_4_7e3``   7e-3    115                   112,010
==================  ======  ====================  =================

``make test`` runs the middle rate at m = 256, t = 4, and ``make regress``
runs it in every mode. The lowest and highest rates are listed in
``dv/tests/tests_dec_full.txt`` and run with ``make test-dec-full`` and ``make
regress``, outside CI. A run takes 47 s to 288 s with its model check, and the
30 runs take about 20 minutes at eight jobs with the build.

Tests with a legal receive set
------------------------------

The receive configuration can only change through a legal commit, and the
legal sets depend on the engine count. These tests commit a set that is legal
at E = 64:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``rx_cfg_limit_<m>_64``
     - the legal set closest to the limit of m (W and the passes are
       computed from the engine count) runs a loopback at 1e-3, decoded
       against the model alone (``+rx_model_only``), and the sets one pass
       above it and one block above
       it (below W = 8) are rejected under traffic with the active set and the
       traffic untouched
   * - ``rx_rate_<m>_<t>``
     - every mode at W = 7 and two passes, which all five m allow at E = 64:
       400 Gb/s over 24 back-to-back frames with data, no FIFO overflow on
       either side, no line stall, the fixed latency of every frame against
       ``LATENCY`` and (W + 1) T + 256, and the output against the model at
       1e-4 (t = 2), 3e-4 (t = 3) or 5e-4 (t = 4). The model is the only
       check of the words and of ``o_rx_tuser``, and a frame's first word is
       found by its place in the output, because a block can leave marked
       uncorrectable soon after lock. At 64 engines ``rx_rate_512_3``
       (seed 89) gives two such blocks, in the design and in the model alike,
       and at E = 32 with W = 7 m = 512 at 1e-3 (t = 3) and 2e-3 (t = 4) did
       the same
   * - ``rx_rate_w8_<m>_<t>``
     - the checks of ``rx_rate_<m>_<t>`` at W = 8 in the 12 modes with m from
       320 to 512, where W = 8 is the largest W that two passes allow.
       ``RX_PASSES`` is 0x22221, because two passes at m = 256 need W = 7 or
       less and one pass keeps the set legal there
   * - ``rx_cfg_early``
     - receive sets outside the limit committed before sync at m = 512 with
       ``RX_CFG_REJECTED`` and ``RX_CFG_APPLIED`` enabled: on an idle line
       (one pass more at m = 256, one block more, W of 4 and 0, no pass at
       m = 384), in hunt on a line of noise (W of 9, one block more, no pass
       at m = 512) and in presync (one pass more at m = 512). Each must set
       ``RX_CFG_REJECTED`` alone and ``o_irq``, leave ``RX_COMMIT``,
       ``RX_COMMIT_PENDING`` and ``RX_CFG_WAIT`` at 0 and keep
       ``RX_ACTIVE`` and ``RX_PASSES_ACTIVE``. The legal set after each group
       (W = 6 and W = 5 at the limit, then W = 7 with two passes) must apply
       at once with ``RX_CFG_APPLIED`` alone. The receiver then locks on the
       last set and decodes 12 frames at 1e-3 against the model, which gets
       every commit from the dump and judges the sets itself
   * - ``irq_64``
     - ``irq`` with ``RX_CFG_APPLIED`` as well
   * - ``prbs_e2e_<m>_<t>``
     - PRBS31 from the transmitter through the line to the receive checker:
       lock on a clean line with ``STATUS.PRBS_LOCK`` and a count of 0, then
       24 single-bit flips forced on decoded beats into the egress, counted
       exactly, then a W1C of ``PRBS_ERROR`` one cycle before, in and after
       the cycle the bit is set (placed from the measured ``o_irq`` delay),
       then a line burst at 0.03 long enough for 64 consecutive errored
       words: loss of lock, ``PRBS_LOSS`` and relock. A reference checker in
       the testbench follows the rules of the specification on every client
       word, and ``CNT_PRBS_ERR`` must equal its count after each phase

They are listed with the other HD tests, and CI and regression below says
which of them run in ``make test``.

The directed cases are error patterns kept in ``gen_cases.py``. The DR-2
patterns were found by a seeded search over the model, and the miscorrection
pattern is seeded random errors at 1e-2 in two blocks. At generation the
model trace must show the rule being reached, or the case is not written.

SD top level
------------

The CI list is ``dv/tests/tests_sd.txt``, run by ``make test``, and
``dv/tests/tests_sd_regress.txt`` holds the other SD tests, run by ``make
regress``. The testbench ``tb_msn_fec_sd`` sends the transmit line over the
soft AWGN channel of the specification (``msn_tb_sd_line``) with a valid
pattern that paces the receive line, and ``check_sd.py`` runs the SD receive
model (``msn_sd_rx_model.py``) on the dumped soft line and compares words,
``o_rx_tuser`` and the counters.

The receiver loses the first frames after a release of ``i_rst_n``, so the
reset tests also check the transmit line. ``sd_rst_pulse`` and ``sd_rst_por``
record every line word that moves and every client word taken from the
release on (``msn_tb_sd_tx_dump``), with cycle 1 being the first cycle after
the release. ``check_sd_tx.py`` compares every frame bit for bit with the
frame that ``SdTransmitter`` of ``msn_sd_model.py`` builds from those client
words in order, and a partial last frame as far as it goes. The model gives
the header, BIP-8, ``config_echo``, the user field (its reset value, because
no commit follows the reset), ``remote_uncorrectable`` (0 on the noiseless
line), every payload and stuff bit and the row and column parity. Two fields
are taken from the line, because they depend on timing that the model does
not follow:

* the payload count, whose three copies must agree, at most 55;
* ``remote_defect``, which must be 1 in the first frame, fall at most once,
  and be 0 in every frame that reaches the line more than 381 cycles after
  the testbench reads ``STATUS`` in sync.

The check also wants the first word taken to be the one the test offered
first after the release, in the cycle the test recorded, whole in a compared
frame. No word may reach the line in or before the cycle in which it was
taken, none may be lost or duplicated, at most 567 (the ingress FIFO and one
frame) may remain in flight besides the words of a last frame cut before its
overhead, and galois must find every row and column of every complete block
a codeword.

Every counter of the specification is compared at the end of a checked run.
The receive counters come from the model. ``CNT_PRBS_ERR`` comes from a PRBS31
checker model run over the model's client words when the checker was enabled
before the dump began, and only over the words taken while it was on when the
test records its changes of ``PRBS_CHK_EN``. ``CNT_TX_WORDS`` and ``CNT_TX_UNDERRUN`` must equal the
words the client model handed over and the underrun cycles the line model saw,
and ``CNT_TX_FRAMES`` must be at least the number of frame heads seen on the
transmit line, because frames that the builder has started may not have
reached the line yet. After a loss the model counts ``CNT_LOF_FRAMES`` from
the decoder flywheel: a tick every ``max(112, f(L) - f(L-1))`` cycles from the
tick of the second last block before the loss, of which the first takes the
last block and every later one up to the cycle of the first frame start of the
next lock counts. f(L) is the start of the loss frame itself when its alignment
word ends in the line word after its first sample, as given under SD decoder,
Special cases in the interface specification. Ticks are counted in the cycles
of the line words holding the first samples of the frames, which the decoder's
frame starts follow by a fixed delay.

Every test also runs on a second seed as ``<name>_s2``, most of them with
another line offset and a rotation of 180 degrees (the known issues list the
exceptions).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``sd_regs_reset``
     - SD reset values, an HD mode rejected at commit, the user overhead
       echoed, ``i_rst_n`` in mid-traffic
   * - ``sd_rate_200g``
     - 20 frames at 200 Gb/s, ``o_tx_tready`` never low, no underrun, the
       transit time of every word bounded
   * - ``sd_dec_5p0``, ``sd_dec_4p35``, ``sd_dec_3p0``
     - 100 frames at each Eb/N0 (about 0, 4 and 10 in 10 blocks
       uncorrectable in the model), bit for bit with the model, and the
       latency fixed and within 628 cycles
   * - ``sd_pace124``
     - frames exactly 124 cycles apart
   * - ``sd_lock``
     - eight offsets with both signs, lock within three frames
   * - ``sd_overrun``
     - a burst at full line rate, ``CNT_SD_OVERRUN`` and the undecoded
       blocks marked uncorrectable
   * - ``sd_overrun_long``, ``sd_overrun_long_clean``
     - 20 frame starts at full line rate (102 or 103 cycles apart), then 24
       frame periods at the 200 Gb/s pace, at 5.0 dB and noiseless. The
       line speeds up from the word holding a frame start
       (``+burst_entry=start``, so two decoded blocks are followed by a frame
       start 102 or 103 cycles later, which holds the next tick back by up to
       10 cycles, the most a line can) or half way through a frame, and slows
       down half way through one. Every block, passed or decoded, bit for bit with the
       model with its ``o_rx_tuser`` marks, ``CNT_SD_OVERRUN`` and
       ``CNT_UNCORR``, and the latency of every block fixed. No transmit
       underrun and ``o_tx_tready`` never low. On the noiseless line every
       client word taken arrives, and exactly the words of passed blocks are
       marked
   * - ``sd_loss``
     - a three-sample slip, loss and relock with blocks in the decoder
   * - ``sd_srst``
     - an RX soft reset with an APB access and a client word in the first
       cycle after it
   * - ``sd_rst_por``
     - ``i_rst_n`` in mid-traffic, an APB setup phase in the first cycle after
       it and the access phase and a client word in the second, relock, and
       every word from the lock frame on in order. Every transmit frame after
       the release against the model (``check_sd_tx.py``), the hunt frame and
       the word of the second cycle included
   * - ``sd_rst_pulse``
     - ``i_rst_n`` low in exactly one cycle in mid-traffic with the client
       always valid, checked as ``rst_pulse``. The relock and everything after
       it bit for bit with the model, and every transmit frame after the
       release against the model (``check_sd_tx.py``), with the word offered
       in the first cycle after the release in it
   * - ``sd_tx_srst``
     - a TX soft reset in mid-traffic, an APB access and a client word in the
       first cycle after it, loss, relock and the words after it in order
   * - ``sd_burst_srst``
     - uncorrectable blocks from a burst at 3.0 dB still in the decoder when
       an RX soft reset comes, then everything after the release bit for bit
       with the model
   * - ``sd_prbs``
     - PRBS31 from the frame builder to the checker over the soft channel at
       5.0 dB, lock, no error and no loss of lock
   * - ``sd_prbs_err``
     - PRBS31 end to end over a noiseless line. Six consecutive blocks each
       get a weight-36 product codeword added on the line, which the decoder
       takes as a valid block, so exactly 216 payload bits reach the checker in
       error. ``CNT_PRBS_ERR`` must equal 216 and a reference checker in the
       testbench, ``PRBS_ERROR`` is set and the lock holds. Four blocks with a
       fifth of their samples inverted then give 64 errored words in a row,
       ``PRBS_LOSS`` is set and the checker locks again. The model checks the
       words, the counters and the PRBS31 count of the whole run
   * - ``sd_irq``, ``sd_irq_line``
     - every interrupt source of the SD build is set while masked, drives
       ``o_irq`` once enabled alone or among the others, survives a clear of
       the other bits and a write without its byte strobe, and clears.
       ``o_irq`` is compared with ``IRQ_STATUS`` and ``IRQ_ENABLE`` at every
       read. ``sd_irq`` raises the four commit bits, ``HDR_ERROR`` (four
       header bit errors), ``UNCORRECTABLE`` (a 4 x 4 square of errors) and
       ``PRBS_ERROR`` (a product codeword) under the model, and clears
       ``HDR_ERROR`` in the cycle hardware sets it, one cycle before and one
       after, as seen on ``o_irq``. ``sd_irq_line`` raises ``SYNC`` (RX soft
       reset), ``LOF`` (a noise burst), ``LOM`` (one frame deleted),
       ``SD_OVERRUN`` (three frames at full line rate) and ``PRBS_LOSS``.
       ``TX_UNDERRUN`` and ``RX_MODE_CHANGE``, which a correct SD block cannot
       raise, must stay clear at every read
   * - ``sd_cnt_snapshot``
     - 12 snapshots under traffic at 4.35 dB: both halves of every counter read
       the same twice, no counter goes down, and ``CNT_TX_WORDS`` and
       ``CNT_TX_FRAMES`` move. Then single client words meet snapshots that
       complete from 2 cycles before to 12 cycles after the edge that takes the
       word: the snapshot steps once, and a later snapshot always holds the
       word. The model checks the counters at the end. The wrap at 2^64 is
       left to ``tb_msn_perf_mon``
   * - ``sd_tx_commit_frame``
     - 12 commits of ``TX_OH_USER`` under traffic, each between two snapshots
       of ``CNT_TX_FRAMES``: frame N (the count) carries the new value and
       frame N - 1 the old one. Each commit waits until frame N of the one
       before it is counted, because a commit that lands on the frame inside
       the bracket would otherwise let the next commit reach frame N. Two commits before one boundary apply the
       shadow once, a shadow write after the commit reaches the frame, and an
       HD mode written while the commit is pending is rejected at the
       boundary. ``TX_SRST`` written right after a commit applies it at once,
       commits in the hold apply in the cycle after their write, and the first
       frames after the release carry the committed value. Every transmit
       frame has the SD mode and drain 0, because the SD transmitter never
       drains, so a commit during a drain cannot arise in this build
   * - ``sd_tx_commit_edge``
     - on a line at full rate, where five frames take 513 cycles, the cycle F
       in which ``CNT_TX_FRAMES`` counts a frame is found by snapshots. Commits
       completing at F - 3 and F - 2 reach that frame, and at F - 1 (the
       boundary cycle) and F the next one. A shadow write at F - 2 reaches the
       frame and one at F - 1 stays in the shadow, and a second commit at F - 1
       stays pending for the next frame
   * - ``sd_rx_cfg_traffic``
     - a receive commit followed at once by ``RX_SRST`` applies in the cycle
       after the ``CTRL`` write, and a commit in the hold in the cycle after its
       own write. After the release, W of 4 and 9 and a passes value of 0 are
       rejected under traffic. ``TOL`` changes committed in the middle of frame
       f - 1 apply at the start of frame f and first judge the alignment word
       of frame f + 1. Four errors in frames f to f + 4 keep sync when ``TOL``
       drops from 6 to 2 at f, errors in f - 3 to f + 1 keep it when it rises
       back at f, and errors in f + 1 to f + 5 lose it at the fifth. A shadow
       write after the commit reaches the boundary, and a shadow out of range
       by then is rejected there. The model follows the same tolerances and
       checks every word and counter after the release
   * - ``sd_rx_prbs_commit``
     - ``PRBS_CHK_EN`` switched through the receive shadow set under PRBS31
       traffic on a noiseless line, with two blocks of weight-36 codewords in
       each phase. A commit that keeps the bit set, and a commit that clears
       it followed by a shadow write that sets it again before the boundary,
       leave ``PRBS_LOCK`` set throughout. Cleared, the lock falls without
       ``PRBS_LOSS`` and the errors are not counted. Set again, the checker
       loads, locks and counts. Then it is cleared and set in consecutive
       frames. ``CNT_PRBS_ERR`` must equal the testbench reference after each
       phase, and the model counts the client words of every phase the
       checker was on, with each change placed anywhere between its commit
       and its apply, and requires the same count at both ends

CI and regression
-----------------

``make test`` runs the top-level tests of the two CI lists,
``dv/tests/tests.txt`` (52 HD tests) and ``dv/tests/tests_sd.txt`` (12 SD
tests). ``make regress`` runs every top-level test of both builds outside CI:
the CI lists, ``dv/tests/tests_regress.txt`` (79 HD tests),
``dv/tests/tests_dec_full.txt`` (30 HD tests) and
``dv/tests/tests_sd_regress.txt`` (38 SD tests). It uses the testbench builds
of ``make test`` and the same checks through ``dv/run_tests.py``, and it fails
on any failure that ``dv/tests/known_failures.txt`` does not list. The lists of
a build are joined into one run, so the longest tests of all of them start
first.

``.ci/run`` must pass in 90 minutes on a machine with two cores and in
about 30 minutes on eight, with the builds, lint, elaboration, unit
testbenches, model tests, mutants and proofs included. The split brings the
top-level part down to 2,100 s of HD and 589 s of SD simulation, against
12,566 s and 3,397 s for every test. These are sums of the seconds of each
test with its checks, run five at a time on an 8-core machine, and
``dv/tests/durations.txt`` keeps the seconds of every test.

``.ci/run`` starts the product-size builds first, with lint, the unit
testbenches, the model tests and ``make formal`` beside them, and then runs
the top-level tests, the elaboration and ``make mutants`` together. Every job
count follows ``nproc``. On a clean clone with an empty ``HOME`` and eight
cores (``bash .ci/run``), on an otherwise idle machine, it passed in 29
minutes, 13 of them in the first step, and used 12,309 s of processor time
(user 11,567 s, system 742 s), at most 5.0 GB in one process. Runs of
earlier trees on the same machine, beside other jobs, used 17,555 s before
the Python checks, the unit testbench builds and the mutant proofs were made
cheaper, and 14,322 s before the HD testbench build and lint were. Measured
piece by piece, these changes saved about 700 s in the HD unit testbench
builds, about 300 s in the mutant proofs, about 200 s in the Python checks of
the top-level tests, about 500 s in the HD testbench build and about 400 s
in the lint. The processor time still needs at least 103 minutes on two
cores, so the two-core budget is not met, and the whole run was not timed
under ``taskset -c 0,1`` (known issues). The coverage report of that run gave
2,653 of 2,658 lines (99.8%), 1,131 of 1,139 branches (99.3%) and every
cover point, and the mutants 47 killed, 7 proved equivalent and M45 waived.

We chose the CI lists by these rules:

* every feature and corner case of the requirements runs at least once (table
  below);
* each family has one representative or a few, and the other modes, rates,
  offsets and seeds of the same checks run in ``make regress``;
* together the CI tests transmit and receive in all 15 HD modes and hit every
  cover point;
* of two tests that check the same thing, CI keeps the shorter one.

The SD build shares the framer, the aligner, the deframer, the client side,
the register block, the performance monitor and the PRBS31 units with the HD
build. CI checks shadow commits, counters and PRBS31 at the top level in the
HD build, and the SD tests in CI cover what the SD build adds: the soft line,
the decoder pace and overrun, the three resets and the interrupts raised by
the line. The targets over 100 frames at three error rates per mode (the
``dec_<m>_<t>_<rate>`` runs and ``sd_dec_*``) are measured by ``make
regress``. In CI, ``tb_msn_sd_decoder`` decodes blocks at three values of
Eb/N0 against the model, and ``dec_256_4_6e3`` runs the worst HD mode.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Family
     - In CI
     - In ``make regress`` only
   * - ``tx_rate_<m>_<t>``
     - m = 256, t = 4 and m = 512, t = 2
     - the other 13 modes
   * - ``rx_rate_<m>_<t>``, ``rx_rate_w8_<m>_<t>``
     - ``rx_rate_384_4``, ``rx_rate_448_3``, ``rx_rate_448_4``,
       ``rx_rate_w8_448_2``, ``rx_rate_w8_512_3``
     - the other 12 modes at W = 7 and 10 at W = 8
   * - ``dec_<m>_<t>_<rate>``
     - ``dec_256_4_6e3``
     - the middle rate of the other 14 modes, the lowest and highest rates of
       all 15
   * - ``rx_cfg_limit_<m>``, ``rx_cfg_limit_<m>_64``
     - ``rx_cfg_limit_384``
     - the other four m, and the five runs at 1e-3 against the model
   * - ``rx_lock_*``, ``rx_case_offset_*``
     - ``rx_lock_256_4``, offsets 1, 63 and 1279
     - ``rx_lock_512_2``, offsets 0, 2, 64, 640, 1215 and 1216, and
       ``rx_lock_straddle_833``, whose presync alignment word straddles two
       line words, so the frame after it is the lock frame in the receiver
       and in the model, checked against the frame count and the blocks
   * - loopbacks and receive cases
     - ``rx_loopback_270``, ``rx_loopback_slip``, ``rx_case_straddle``,
       ``rx_case_loss5``, ``rx_case_hdr_err``
     - ``rx_loopback``, ``rx_loopback_ber``, ``rx_case_clean``,
       ``rx_case_slip``
   * - interrupts and PRBS31 end to end
     - ``irq_64``, ``prbs_e2e_256_4``
     - ``irq`` (``irq_64`` raises the same sources and ``RX_CFG_APPLIED``),
       ``prbs_e2e_512_2``
   * - receive mode changes and relock
     - ``rx_mode_gap``, ``rx_mode_lost_countdown``, ``rx_mode_t_rise``,
       ``rx_mode_split_noisy``, ``rx_mode_restart_hdr_err``,
       ``rx_restart_256``
     - ``rx_mode_split_header`` (the frame plan of ``rx_mode_split_noisy``
       without line errors), ``rx_mode_lost_noisy``,
       ``rx_mode_restart_hdr_dec``, ``rx_relock_shorter``,
       ``rx_mode_loop_512_256``, ``rx_restart_256_noisy``,
       ``rx_restart_320``, ``rx_restart_320_noisy``
   * - SD
     - ``sd_regs_reset``, ``sd_rst_por``, ``sd_rst_pulse``, ``sd_lock``,
       ``sd_rate_200g``, ``sd_pace124``, ``sd_overrun``, ``sd_overrun_long``,
       ``sd_srst``, ``sd_tx_srst``, ``sd_burst_srst``, ``sd_irq_line``
     - ``sd_dec_5p0``, ``sd_dec_4p35``, ``sd_dec_3p0``, ``sd_loss``,
       ``sd_prbs``, ``sd_prbs_err``, ``sd_irq``, ``sd_cnt_snapshot``,
       ``sd_tx_commit_frame``, ``sd_rx_cfg_traffic``, ``sd_tx_commit_edge``,
       ``sd_rx_prbs_commit``, ``sd_overrun_long_clean``, and the ``_s2``
       run of every SD test

Every HD test that this table does not give as regression only runs in CI.
The table below maps each feature and corner case of the requirements to the
CI tests that run it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Feature or corner case
     - CI tests
   * - transmit in every HD mode, bit for bit
     - ``tx_modes``
   * - 400 Gb/s over 20 back-to-back frames, no FIFO overflow, no line stall
     - ``tx_rate_256_4``, ``tx_rate_512_2`` and the five CI ``rx_rate`` runs
   * - receive in every HD mode
     - the CI lists together (``cp_rx_mode_*``), the five ``rx_rate`` runs
       for the modes that no other CI test receives
   * - fixed latency per mode, within (W + 1) T + 256, ``LATENCY``
     - ``rx_latency``, ``rx_latency_256_4``, the CI ``rx_rate`` runs,
       ``sd_pace124`` and the other SD runs with ``--latency``
   * - lock within three frames from any offset and rotation
     - ``rx_lock_256_4``, ``rx_case_offset_1``, ``rx_case_offset_63``,
       ``rx_case_offset_1279``, ``rx_loopback_270``, ``sd_lock``
   * - alignment word straddling two line words under 270 degrees
     - ``rx_case_straddle``
   * - loss after five bad alignment words and not four
     - ``rx_case_loss5``
   * - bit slip
     - ``rx_loopback_slip``, ``dec_dr10_slip``
   * - header errors, corrected and uncorrected, and prediction
     - ``rx_case_hdr_err``, ``rx_hdr_predict``
   * - mode change in the middle of a window
     - ``rx_mode_gap``, ``rx_mode_lost_countdown``, ``rx_mode_t_rise``,
       ``rx_mode_split_noisy``, ``rx_mode_restart_hdr_err``,
       ``rx_cfg_traffic``
   * - transmit drain, a commit during a drain, client backpressure
     - ``tx_backpressure``, ``tx_commit_frame``
   * - line stall with C_max (DR-9)
     - ``tx_stall``, ``tx_prbs``
   * - decoded output and counters against the model
     - ``dec_256_4_6e3``, ``dec_dr1_256_4``, ``dec_dr5_320_3`` and the other
       ``check_dec.py`` runs
   * - a row and a column decoder correcting the same bit in one cycle
     - ``dec_dr2_same``, and in flight ``dec_dr2_flight``
   * - a miscorrection into the outgoing block
     - ``dec_miscorrect``
   * - stored syndromes against the window data at the top level
     - ``dec_dr5_320_3`` (``+synd_check``)
   * - chain start, loss with blocks in the window
     - ``rx_chain_start_rows``, ``rx_case_loss_block``, ``dec_dr10_slip``
   * - far-end restart in the same mode with blocks in the window
     - ``rx_restart_256``
   * - an uncorrectable burst followed by a reset under traffic
     - ``dec_srst``, ``sd_burst_srst``
   * - ``i_rst_n`` alone in mid-traffic, an access in the first cycle after it
     - ``rst_loopback``, ``rst_pulse``, ``regs_reset``, ``sd_rst_por``,
       ``sd_rst_pulse``, ``sd_regs_reset``
   * - transmit soft reset alone in mid-traffic, an access in the first cycle
       after it
     - ``tx_srst``, ``sd_tx_srst``
   * - receive soft reset alone in mid-traffic, an access in the first cycle
       after it
     - ``rx_srst``, ``dec_srst``, ``sd_srst``
   * - shadow commit under traffic, transmit and receive
     - ``tx_commit_frame``, ``tx_commit_edge``, ``rx_cfg_traffic``
   * - configuration limit, rejection under traffic and before sync
     - ``rx_cfg_limit_384``, ``rx_cfg_early``
   * - PRBS31 generation and checking
     - ``tx_prbs``, ``prbs_e2e_256_4``
   * - counters and snapshots
     - ``cnt_snapshot``, and the counters read at the end of every
       ``check_dec.py`` and ``check_sd.py`` run
   * - interrupt
     - ``irq_64``, ``sd_irq_line`` (``SD_OVERRUN`` among the line sources)
   * - register reset values
     - ``regs_reset``, ``sd_regs_reset``
   * - SD at 200 Gb/s with six half-iterations
     - ``sd_rate_200g``, ``sd_pace124``
   * - SD overrun
     - ``sd_overrun``, ``sd_overrun_long``

We checked the coverage of the CI lists on the databases of the last full
``make regress``. It ran before both tops registered ``i_rst_n``, on lists
without ``rst_pulse``, ``sd_rst_pulse``, ``sd_rst_pulse_s2`` and the four
``rx_restart_*`` tests. There the merge of the unit runs with the runs of the
CI lists gave the same figures as the merge with every top-level test, file by
file. In CI the same databases come from ``make test``, whose report merges
exactly these runs.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Runs merged
     - Lines
     - Branches
     - Cover points
   * - unit runs and the CI lists (83 runs)
     - 2,600 of 2,605 (99.8%)
     - 1,131 of 1,139 (99.3%)
     - 52 of 52
   * - unit runs and every top-level test (226 runs)
     - 2,600 of 2,605 (99.8%)
     - 1,131 of 1,139 (99.3%)
     - 52 of 52

The last full ``make regress`` ran on the present RTL, three tests at a time
on an 8-core machine shared with synthesis, layout and other builds. It took
2 hours 45 minutes after 45 minutes of builds, and no design assertion fired
in any test. The models and checks were made faster after that run. On the
dumps of every CI test and of 74 regression tests the faster checks print the
same lines and verdicts as those of the run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - Tests
     - Passed
     - Failed
   * - HD (``tests.txt``, ``tests_regress.txt``, ``tests_dec_full.txt``)
     - 163
     - 163
     - 0
   * - SD (``tests_sd.txt``, ``tests_sd_regress.txt``)
     - 50
     - 50
     - 0

Long run
--------

``make longrun`` runs ``rx_longrun`` outside CI, because it takes several
minutes. The transmit line is looped back at m = 256, t = 2 with
binary-symmetric errors at 1e-4 (the rate of ``rx_loopback_ber``) and
``RX_CFG.TOL`` at its reset value of 6.
The client is idle and nothing is dumped. Any loss of frame fails the run.
``LONGRUN_BER``, ``LONGRUN_MODE`` and ``LONGRUN_FRAMES`` override the
defaults.

At 1e-4 no alignment word is expected to have more than six errors, so we
also ran it at 2e-2, the error rate of DR-12, where about one word in 3,400
is bad and must be bridged by the flywheel. Neither run is long enough to show
the false-loss interval of the finding itself, which at a tolerance of 3 is
about one loss in 10^7 frames. At a tolerance of 6 the binomial estimate is
about 2e-18 losses per frame at 2e-2.

.. list-table::
   :header-rows: 1
   :widths: 16 14 18 18 16 18

   * - Bit error rate
     - Frames
     - Bit errors
     - Header errors
     - Losses of frame
     - Wall time
   * - 1e-4
     - 50,000
     - 327,811
     - 0
     - 0
     - 7.3 min
   * - 2e-2
     - 50,000
     - 65,645,994
     - 1,936
     - 0
     - 7.5 min

Formal
------

``make formal`` runs every harness in ``dv/formal/`` first as concurrent
assertions in Verilator under random traffic, at the sizes that ship, and then
proves its properties with SymbiYosys at the sizes in its ``.sby`` file. CI
runs it beside the product-size builds, at a lower priority. A missing tool, a failed
simulation, a failed or undecided induction, or a cover point not reached
fails the target. The proofs take two solver processes at a time.

``make formal`` takes about 11 minutes on two cores.

Syndrome store
~~~~~~~~~~~~~~

The harness ``dv/formal/msn_fv_synd_store.sv`` holds
``msn_hd_syndrome_store`` at GF(2^4) (x^4 + x + 1) with M_MAX = 8, the modes
m = 6 and m = 8, E = 2, T_MAX = 2 (S1, S3 and parity) and three pair entries,
the fewest at which a commit has both neighbours. Beats carry two rows, so a
block arrives in four beats.

Every input is free apart from the input contract, which the harness states
with its reasons:

* pair entries, mode, first component and flip positions are in range, and
  the positions of one engine differ (the store's own assertions);
* a block arrives in row order from row 0, every block takes the next pair
  entry of the ring, and a linked block opens the entry that collected the
  columns of its predecessor and keeps its mode;
* a commit goes to a pair that exists, in its mode, flips only bits of its
  own blocks and none in an all-zero predecessor, and names as neighbours the
  entries that hold the other half of each flipped bit;
* no commit lands on an entry that a first beat clears in the same cycle.

A reset may come in any cycle. The harness keeps a copy of the window bits
that beats write and commits toggle, the pairing of every entry, and a running
sum of the syndrome contributions of every bit that changes, kept per entry
from that pairing and built from the polynomial alone. An entry is compared
from the beat that clears it until its column block is overwritten or a
reset.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Property
     - Proof
     - Run time
     - Result
   * - Every stored syndrome of a compared entry equals the running sum, one
       task per component index (eight tasks)
     - k-induction, depth 6, smtbmc with bitwuzla
     - index 0 in 65 s of processor time (128 s with yices), the nine tasks
       not timed alone since the change of solver
     - pass
   * - The read port returns the running sum of the lanes it reads
     - in the same tasks
     -
     - pass
   * - Three cycles after a request, the check port answers the masked OR of
       the stored syndromes of the entry, for every entry
     - in the same tasks
     -
     - pass
   * - A commit with both neighbours, a nonzero read, and a zero and a
       nonzero check of a pair with both halves are reached
     - cover, depth 14 (all reached within 4 steps)
     - in the nine tasks
     - reached
   * - The running sum equals the syndromes recomputed from the window copy,
       and reads and checks of compared entries return the running sum
     - Verilator, 20,000 cycles of random legal traffic
     - 41 s with the build
     - pass

The induction proves the store against the running sum. The step from the
running sum to a full recomputation over the window copy is checked in every
simulated cycle but not proved, because with the recomputation in the proof
the solvers did not finish four steps of bounded checking in ten minutes (sums
of table values at symbolic positions). A proof over all 24 stored syndromes
at once did not finish either, so each index is its own task.

We checked that the proof is not vacuous with a planted fault: the column flip
of the last component counted in every syndrome of the crossing component
instead of in its parity alone. The index 0 task fails on it with a
counterexample, and the Verilator run stops at the first such commit.

Client FIFOs and the beat queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three harnesses prove that the block's word queues keep order and lose,
duplicate or invent nothing. They cover the three FIFOs of the data path: the
transmit ingress (``msn_tx_ingress``, 512 client words in two banks and an
eight-word prefetch queue), the receive egress FIFO (``msn_rx_egress_fifo``,
up to two words written a cycle into two banks) and the beat queue of the
transmit beat pipe (``msn_frame_beat_queue``).

Each harness follows two tagged words. The solver picks which word becomes A
and which later word becomes B (on the egress FIFO also the second word of
A's own cycle). The harness keeps each tag's data and the number of words
that must leave before it, and checks that the word leaving when that count
runs out is the tagged one. Because the tag can fall on any word, every word
leaves exactly once, at its own place in the order of entry, with its data.
The harness also counts the words in flight, so a word can only leave while
one is held. For the induction the harness states where a tagged word sits
(queue entry, register, or bank row at its index) and the units' own
bookkeeping (levels, pointers, credits), reaching them by hierarchical
reference. These state assertions are proved along with the properties.

The inputs are free apart from these contracts:

* beat queue: a beat is written only when the queue has room after the pop of
  the same cycle, as the frame builder's credit ensures;
* egress FIFO: words are written only while the level leaves room for them
  (the unit's own assertion);
* transmit ingress: the framer pops no more words than the heads offer. The
  client is free, so the proof also holds for a client that withdraws a word.

A reset or a synchronous reset may come in any cycle and drops the tags. The
sizes are the smallest that keep the structure of each unit:

* beat queue: the shipped depth of 5 with 4-bit beats;
* egress FIFO: 8 entries (4 rows a bank) with the shipped 1024-bit words and
  tuser bit;
* transmit ingress: the unit has no parameters, so it keeps its 512 words and
  eight-word queue. The ``.sby`` script cuts the client word to 8 bits in a
  copy of ``msn_pkg``, because at 1024 bits the induction step had not ended
  after five minutes and we stopped it. The unit only moves words, so the width
  leaves its control unchanged.

The Verilator runs use the shipped sizes: beats of ``$bits(tx_beat_t)`` +
``BEAT_W`` bits in a queue of 5, an egress FIFO of 256 words, and the
ingress as it is. Stimulus drifts between rates that fill and drain each
unit, and each run fails unless A and B leave a minimum number of times and
the full and flush cases are reached.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Property
     - Proof
     - Run time
     - Result
   * - Beat queue: A and B leave at their places with their data, B never
       before A, and a beat is offered exactly while one is held
     - k-induction, depth 4, smtbmc with yices
     - under 1 s
     - pass
   * - Egress FIFO: A and B leave at their places with their data and tuser,
       B never before A, and a word leaves only while one is held
     - k-induction, depth 3, smtbmc with bitwuzla
     - 44 s
     - pass
   * - Egress FIFO: a word with k words ahead of it leaves within k + 3
       cycles of its write
     - in the same task
     -
     - pass
   * - Transmit ingress: A and B are popped at their places with their data
       (both in one cycle when they are the two heads), B never before A, and
       the heads offer no more words than the unit holds
     - k-induction, depth 3, smtbmc with bitwuzla
     - 24 s
     - pass
   * - Transmit ingress: while the unit holds a word, the heads are never
       empty for more than four cycles in a row, and ``o_tx_tready`` is high
       exactly while the level is at most 504
     - in the same task
     -
     - pass
   * - A leaving a full beat queue during a write, B leaving the egress
       FIFO right after A with the FIFO nearly full, and A and B popped
       from the ingress in one cycle
     - cover, depth 10 to 16
     - 4 s for the three tasks
     - reached
   * - The same properties as concurrent assertions, with a beat offered the
       cycle after its write, an egress word written into an idle FIFO out
       three cycles later and every one within ``DEPTH`` + 3 cycles, and a
       word taken into an empty ingress offered five cycles later
     - Verilator, 20,000 cycles (beat queue, egress FIFO) and 40,000 cycles
       (ingress) of random traffic
     - 40 s with the builds
     - pass

We checked that each harness can fail with faults planted by
``dv/formal/plant_faults.py`` in a copy of ``rtl/``. For each fault it runs
the proof, a bounded run of 12 to 20 steps without the state assertions
(task ``bmc``, outside ``make formal``), which names the property that
breaks, and the Verilator run. All three failed on every fault. The
Verilator runs stop at the first failing assertion, which was a state
assertion each time:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Planted fault
     - Proof and bounded run
     - Verilator
   * - Beat queue: a beat written during a pop lands one entry past the
       end of the queue
     - base case and induction fail at ``a_stored``, bounded run fails
       ``a_in_order`` at step 3
     - ``stored_a``
   * - Egress FIFO: the second word of a pair written from an odd pointer
       takes the bank row of the first
     - induction fails at ``b_stored``, bounded run fails ``b_in_order`` at
       step 6
     - ``stored_a``
   * - Egress FIFO: the last word is read only once another word follows it
     - induction fails at ``a_stored`` ,
       bounded run fails ``a_in_time`` at step 4
     - ``stored_a``
   * - Transmit ingress: the second fetched word repeats the first
     - induction fails at ``a_stored``, bounded run fails ``b_in_order`` at
       step 15
     - ``stored_a``
   * - Transmit ingress: a single word left in the banks is never read
     - induction fails at ``wait_consistent``, bounded run fails
       ``head_in_time`` at step 7
     - ``pipe_a``

The proofs leave these cases open:

* The ingress proof runs with 8-bit words. A fault in the upper bits of the
  1024-bit path is seen by the Verilator run only.
* The egress FIFO is proved at 8 entries. The shipped 256 entries run in
  Verilator only.
* The RAMs are the behavioural model of ``msn_ram_1r1w``. The macro tiling
  under ``MSN_ASAP7_MACROS`` is not in the proofs.
* The ingress promises no exit time, because the framer decides when to pop.
  Only the time to fill the heads is proved.

Latency block queue
~~~~~~~~~~~~~~~~~~~

``msn_rx_latency`` times each block for ``LATENCY`` through a ring of
``QUEUE`` entries (4 in both builds). A parsed block with a nonzero payload
count is queued with the ordinal of its first client word and its stamp, and
the head entry pops when the client word of that ordinal leaves. The register
then reads the current cycle less the stamp.

The harness ``dv/formal/msn_fv_rx_latency.sv`` follows two tagged blocks in
the same way as the FIFO harnesses. The solver picks which queued block
becomes A and which later one becomes B. For each tag the harness keeps the
ordinal of its first word, counted from the payload counts of the parsed
blocks since the last reset, its stamp, taken from the decoder output as the
specification describes it, and the number of blocks that must pop before it.
It checks that A pops exactly in the cycle its first word leaves, with no
block left ahead of it, and that the register reads A's latency in the next
cycle. Because the tag can fall on any block, every block with words pops
exactly once, in order, at its own first word, and the harness also checks
that no pop takes an empty queue. A stamp register that has not been loaded
since reset holds an unknown value in the design, so the latency of a block
that carries one is not compared. For the induction the harness states the
counters, the pointers, the valid bits of the ring, the order of the queued
first words between the words taken and the words announced, and the entry
of each tagged block.

The inputs are free apart from this contract: a block with words is parsed
only while an entry is free or the head pops in the same cycle (the unit's
own assertion), a client word leaves only when parsed blocks have announced
it, and fewer words are outstanding than the ordinals count. A push into a
full ring in the cycle of a pop takes the entry that the pop frees. A reset or a synchronous reset may come in any
cycle. The proof keeps the shipped four entries and cuts stamps to 6 bits in a
copy of ``msn_pkg`` and word ordinals to 5 bits in a copy of the unit, because
at 16 and 10 bits the induction step had not ended after ten minutes with
yices or bitwuzla. The queue only carries these fields, so their width leaves
its control unchanged. The Verilator run keeps the shipped widths and drifts
between rates that fill and drain the ring.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Property
     - Proof
     - Run time
     - Result
   * - A and B pop exactly when their first words leave, B never before A,
       the register then reads their latency, and no pop takes an empty
       queue
     - k-induction, depth 4, smtbmc with bitwuzla
     - about 30 s
     - pass
   * - A pops from a full ring in a cycle that parses a block, and B's
       latency is read with the ring empty after it
     - cover, depth 16
     - 3 s
     - reached (step 6)
   * - The same properties as concurrent assertions, with the latency read
       the cycle after the pop
     - Verilator, 100,000 cycles of random traffic at 16-bit stamps and
       10-bit ordinals
     - under 1 s
     - pass

Three faults planted by ``dv/formal/plant_faults.py`` were each caught by the
proof, by the bounded run and by the Verilator run:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Planted fault
     - Proof and bounded run
     - Verilator
   * - A block pops at the next client word instead of its first
     - proof fails at ``b_in_order``, bounded run fails ``a_in_order``
     - ``a_early_a``
   * - A pop drops the blocks queued behind it
     - proof fails at ``a_stored``, ``b_stored``, ``counters_match`` and
       ``queue_match``, bounded run fails ``b_in_order``
     - ``state_a``
   * - A block is queued with the stamp of the block behind it
     - proof fails at ``a_stored``, bounded run fails ``a_latency``
     - ``state_a``

The proof does not cover the stamp of a block on the line
(``o_block_stamp``), which the top-level decoder runs check through
``LATENCY``.

Beat slice
~~~~~~~~~~

``msn_beat_skid`` is the two-entry register slice at the beat outputs of the
frame builder and both encoders. The harness ``dv/formal/msn_fv_beat_skid.sv``
follows two tagged beats and counts the beats held, as the queue harnesses
do. Each tag also keeps the number of cycles with the sink ready that it may
still wait. Every input is free, so the proof also holds for a sender that
withdraws a beat. The Verilator run holds a stalled beat, because the slice
asserts that its sender does. A reset or a synchronous reset may come in any
cycle. In reset the slice keeps ``o_ready`` high, since every sender is
flushed by the same reset, and whatever is offered then is dropped. The proof
runs at 4-bit beats. The slice only moves data, so the width leaves its
control unchanged, and the Verilator run uses the shipped
``$bits(tx_beat_t)`` + ``BEAT_W`` bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Property
     - Proof
     - Run time
     - Result
   * - A and B leave at their places with their data, B never before A, and
       a beat is offered exactly while one is held
     - k-induction, depth 3, smtbmc with yices
     - under 1 s
     - pass
   * - A beat taken with k beats ahead of it leaves by the (k + 1)th later
       cycle in which the sink is ready, and a beat not taken stays on the
       output unchanged
     - in the same task
     -
     - pass
   * - ``o_ready`` is high exactly while fewer than two beats are held, and
       after a reset cycle the slice is empty with ``o_ready`` high
     - in the same task
     -
     - pass
   * - No input port reaches ``o_ready`` without passing a flip-flop
     - Yosys input cone in the ``.sby`` script, in every task
     -
     - pass
   * - A leaving a full slice with a beat offered, and B leaving after a
       stall while a new beat is taken
     - cover, depth 12
     - under 1 s
     - reached (steps 3 and 4)
   * - The same properties as concurrent assertions, with a beat taken with
       nothing ahead of it offered in the next cycle, and ``o_ready``
       falling only after a beat is taken behind a stalled one and rising
       only after a beat leaves or a reset
     - Verilator, 20,000 cycles of random traffic
     - about 10 s with the build
     - pass

Three faults planted by ``dv/formal/plant_faults.py`` were each caught by the
proof, by the bounded run and by the Verilator run:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Planted fault
     - Proof and bounded run
     - Verilator
   * - The skid entry takes every offered beat, so a beat held there is
       overwritten
     - induction fails at ``b_stored``, bounded run fails ``a_in_order`` at
       step 5
     - ``stored_a``
   * - The beat in the skid entry is dropped when the output frees with no
       beat offered
     - induction fails at ``head_present``, bounded run fails at step 4
     - ``a_no_loss_no_duplication`` of the slice
   * - The synchronous reset leaves the held beats in the slice
     - base case and bounded run fail ``head_present`` and ``reset_empty`` at
       step 2
     - ``reset_a``

We also ORed ``i_ready`` into ``o_ready`` by hand. The cone check then stops
every task, and without the check the induction fails at
``ready_from_state``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the planted faults, drawn with ``shuf`` by
``draw_mutants.py`` over the units and their lines, half in control logic,
with assertions and parameter checks left out. Each row gives the old text,
the new text and the test that must catch it. ``make mutants`` copies
``rtl/``, ``dv/`` and the Makefile for each row, applies the fault to the
copy and makes there the target that ``make test`` makes for that test, so
the file list, the model vectors, the seeds and the hierarchical blocks are
the same. A row is killed only when the testbench fails a check, an
assertion or its cycle watchdog. A build error, a line that no longer
matches or a wall-clock time-out fails the target and is never a kill. A
survivor fails the target unless a proof named in its resolution passes,
or it is waived with a reason (at most two) or listed as a known issue.

A row builds its testbench with the flags of ``make test`` (``COVERAGE=1``),
and every testbench compiles its C++ through ccache in ``build/ccache``.
``CCACHE_BASEDIR`` and ``CCACHE_NOHASHDIR`` let the copy of each row hit the
entries that ``make test`` left. The unit testbenches are verilated without
grouping their C++ files (``--output-groups 0``), so a one-line fault misses
the cache only in the files of the module it changes. ``make mutants``
depends on the unmutated unit tests, which must pass first. Rows start
longest first, one on each core, and a row waits while the rows running
would pass ``MUTANT_MEMORY`` GB with it. The four SD decoder rows run one
seed of the line plan (``SD_DECODER_SEEDS=1`` in the test column), which
kills or proves each of them.

Held to two cores after ``make test`` (``taskset -c 0,1 make mutants``), the
table took 29.6 minutes and 3,510 s of processor time, with 47 rows killed,
7 proved equivalent and M45 waived. The slowest rows were M40 (828 s), M20
(248 s, its proof included), M39 and M41 (about 210 s each) and M47 (207 s,
its proof included).
The proofs of M08, M20 and M47 were made cheaper after that run. M08 now runs
on z3 and M20 on bitwuzla at the same depths, and M47 proves every partition
with ABC. Alone on a loaded machine their proofs took 15 s, 235 s and 147 s of
processor time, against 147 s, 295 s and 254 s before, with the same
verdicts.

A fault that changes only a condition with no effect in either form is
proved with eqy. A fault that changes only a reset value cannot be, because
eqy starts every register from an arbitrary value. These rows are proved from
reset with SymbiYosys instead. ``dv/mutants/sby/make_proofs.py`` writes one
proof per row (``dv/mutants/sby/<row>.sby``) from a short entry of its own,
and ``make mutants`` runs it, original tree against the planted copy, when
the row survives. The proof works as follows:

* Both copies of the module that holds the changed line are read and placed
  in a miter that drives them from the same inputs. ``i_rst_n`` is low in the
  first cycle, and from the second cycle on every output of the two copies
  must be equal.
* Registers and RAM words without a reset start at zero in both copies, and
  so do undefined constants such as the RAM read data after a cycle without
  a read. A pass holds for this start only.
* A module that both builds instantiate is proved once per build
  (``BUILD_SD`` of 0 and 1).
* The engine is ABC's signal correspondence followed by PDR, which is
  complete. Every task must report PASS. A counterexample, an undecided
  result or the one-hour limit fails the row, and so does a missing ``sby``
  or ``yosys-abc``.
* An entry can name lemmas instead, for a register that differs between the
  copies while some state hides it. Each copy is then flattened and every
  register of it is compared in every cycle, the reset cycle included. A
  register named by a lemma may differ while the lemma's condition holds,
  and a lemma can name a bit range of a register. The proof is k-induction
  with ``smtbmc``, at depth 2 and with yices unless the entry gives its own
  depth or solver. A missing solver fails the row.
* In such a proof the mutant reads the original's value of every register
  that must be equal, the ports and the lemma registers aside. This is
  sound because that equality is asserted from the first cycle, so the first
  cycle in which it fails is still a counterexample. It keeps the solver from
  having to prove the two copies of the logic equal.
* Before the proof runs, the runner writes it afresh from the current RTL and
  fails the row if the committed file differs, so a port added later cannot
  go unchecked.

An entry can narrow the comparison where the interface allows it: an output
compared only while its valid is high, a rule of the interface assumed on the
inputs, or an internal signal cut to one free value that both copies share.
The resolution column names every narrowing of its row. That the miter can
fail was checked by runs of changed proofs. Without the ``o_info_valid`` condition of M21, or
without the ``o_info_emit`` term of M22, the proof gives a counterexample.
Without the ``phase_r`` condition of its lemma, the M52 proof fails at step
1, and so does it against a copy whose ``phase_r`` is reset to 0. The M08
proof fails at step 1 without the ``fetch_count_r`` condition. Without the
conditions on the queue entries of M08, or without the condition on
``check_en_r4`` of M20 (SD task), the induction step fails and the proof
ends undecided.

Coverage and cover points
-------------------------

The test run of ``make test`` is also the coverage run. The unit testbenches,
the SD decoder testbench and both top-level testbenches are built once, with
Verilator line and user coverage, and every test runs once on them and is
judged by its own checks. Every run writes its own coverage database, and
``make test`` ends with the report, which merges them with
``verilator_coverage --write``. ``make coverage`` runs the report alone over
the databases of the last ``make test``. ``COVERAGE=0`` builds without
coverage and skips the report, which ``make mutants`` does for every row.

Only RTL is counted. ``dv/coverage/msn_cov.vlt`` turns coverage off for the
testbench sources, and the report fails if the merged database holds a line
or branch point outside ``rtl/``. The report (``coverage.txt`` under the build
folder's ``coverage`` folder) gives lines and branches hit per RTL file and in
total over ``rtl/``. A line counts as hit when any instance ran it. The
branches are the arms of every ``if`` and every case item. The report fails
``make test`` when either total is below 90%, when a run wrote no database,
when an RTL module has no coverage point, or when a listed cover point was
not hit. A test listed in ``dv/tests/known_failures.txt`` whose run wrote no
database is named in the report and not counted.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, each with
its reason. There are two kinds:

* the ``ifndef SYNTHESIS`` regions of every RTL file, which hold assertions,
  cover properties and their helper logic;
* functions that only compute localparams (constant tables such as masks,
  power tables and mode tables), which run at elaboration and never in
  simulation.

An exclusion that excludes nothing fails the report, so none can outlive the
code it was written for.

Coverage slows the simulations. An HD top-level test takes 12% to 33% longer
with it and an SD top-level test about twice as long, and the engine array
testbench needs about 4.2 GB to build with coverage. The HD testbench compiles
its cold code, which holds the coverage set-up, at ``-O0``
(``HD_CXX_OPTS`` in the Makefile).

The cover points are ``cover property`` statements of a checker
(``dv/coverage/msn_tb_cover_points.sv``) that the HD top-level testbench
binds into ``msn_fec_hd`` when it is built with coverage. Each one lands in
the database under its own label, and the report looks every label of
``dv/coverage/cover_points.txt`` up by name. A label that was not hit, is
missing from the database or is missing from the list fails the report,
except a label listed with its reason in ``dv/coverage/known_missed.txt``,
which the report names as a known miss. That list is empty. The HD
top-level tests must reach:

* every HD mode at a transmitted frame start and as the receive mode;
* a transmit drain towards a larger m and one towards a smaller m, and a
  commit made while a drain runs;
* alignment gained at each of the four rotations, and a frame start at bit
  offsets 0, 1, 63, 64, 1215, 1216 and 1279 of a line word;
* a loss after five bad alignment words, and a good word after four bad ones
  that keeps the sync;
* a header corrected with three bit errors, and a header error;
* a row-half flip whose crossing into a pair entry cleared by a chain
  restart is dropped;
* a transmit soft reset with words in the ingress FIFO, and a receive soft
  reset while in sync;
* a client held by the ingress FIFO at the ``o_tx_tready`` threshold.

Netlist test
------------

``make gls`` (outside CI) runs one top-level test of each build with the
synthesized netlists of the smaller units in place of their RTL, and the rest
of the top in RTL. The units are ``GLS_TOP_UNITS_HD`` and ``GLS_TOP_UNITS_SD``
of ``syn/Makefile``, synthesized by ``make synth`` at the parameters of their
build. The tests are entries of the test lists and run with the same checks as
on RTL:

* HD: ``rx_rate_256_2``, a loopback at m = 256, t = 2, W = 7 and two passes
  with errors at 1e-4, which checks the transmit line and the words,
  ``o_rx_tuser``, output times and counters against the decoder model;
* HD: ``dec_256_2_2e3``, the middle error rate of m = 256 and t = 2 over 100
  frames, checked in the same way;
* SD: ``sd_rate_200g``, a loopback of 20 frames at 200 Gb/s, and
  ``sd_dec_4p35``, 100 frames at the middle Eb/N0 of 4.35 dB, which check the
  words, ``o_rx_tuser``, counters and latency against the SD receive model.

``dv/tb/gls/netlist_top.py`` puts each netlist behind a module with the name,
parameters and port names of its RTL, so the parent connects the flat netlist
vectors by name, and the build stops when a parameter differs from the one the
netlist was synthesized with. Verilator needs about 20 kB per netlist cell and
a hierarchical build elaborates all its blocks in its first pass, so each
netlist is verilated alone into a library (``--lib-create``) that the top
links. The HD engine and the SD engine stay hierarchical blocks, so their
netlists are compiled once for all instances.

The cells are the ASAP7 RVT models and ``empty.v`` of the platform. Verilator
reads the platform's flop model, but its timing-check table gives 2.5 times
the C++ of a flop written from the Liberty function, so
``DFFHQx4_ASAP7_75t_R``, the only flop in these netlists, comes from
``dv/tb/gls/msn_gls_cells.v``. The macros use the model of
``fakeregfile_128x64`` in ``dv/tb/gls/``. Verilator is two-state, so the reset
from X is checked by the unit reset check in Icarus, which ``make gls`` runs
first on the same units.

The units that run as netlists are these. Cells are the standard cells and
macros of the netlist. The HD engine netlist runs in all 64 engines, the
conflict record netlist in all 16 records, and each SD stage netlist in all
16 SD engines.

==========================  ==========  ==========
Unit                        HD cells    SD cells
==========================  ==========  ==========
``msn_regs``                3,470       3,096
``msn_perf_mon``            10,245      10,245
``msn_tx_ingress``          104,587     104,587
``msn_frame_builder``       192,144     192,145
``msn_sd_encoder``                      104,618
``msn_tx_gearbox``          93,175      71,234
``msn_rx_aligner``          123,592     40,171
``msn_rx_deframer``         130,118     263,811
``msn_rx_egress``           143,560     115,088
``msn_rx_latency``          1,128       1,143
``msn_prbs_checker``        11,839      11,839
``msn_hd_scheduler``        6,470
``msn_hd_engine``           25,591
``msn_hd_conflict_record``  83,818
``msn_sd_eng_select``                   33,810
``msn_sd_eng_syndrome``                 6,228
``msn_sd_eng_algebra``                  1,715
``msn_sd_eng_metric``                   42,552
``msn_sd_eng_extrinsic``                172,316
==========================  ==========  ==========

The other units stay RTL. Verilator would need about 16 GB for the HD encoder
(815,789 cells), and the syndrome store groups, the window planes and bands
and the SD decoder buffers are larger still. The engine array shell, the SD
output unit (140,103 cells), the SD schedule and the shells of the HD
decoder, the syndrome store, the window, the SD decoder and the SD engine are
not in the lists.

Results, with the netlists in place:

==================  =====  ======  ===================================================  ==============
Test                Build  Result  What was compared                                    Make target
==================  =====  ======  ===================================================  ==============
``rx_rate_256_2``   HD     pass    transmit line, 1,124 client words, tuser, counters   ``make gls``
``dec_256_2_2e3``   HD     pass    4,448 client words, tuser, counters, 14,227 decodes  ``make gls``
``sd_rate_200g``    SD     pass    1,102 client words, tuser, counters, latency         ``make gls``
``sd_dec_4p35``     SD     pass    5,512 client words, tuser, counters, latency         ``make gls``
==================  =====  ======  ===================================================  ==============

These results and the unit reset check below come from one ``make gls`` run
on the present RTL.

The unit reset check passed on all 13 HD and all 16 SD netlists of these
lists. The first ``make gls`` after synthesis takes about an hour per build,
most of it verilating the netlists one at a time, and its largest process is
the verilation of the SD deframer at 5.1 GB. With the netlists and testbenches
built, ``make gls`` takes 10 minutes and peaks at 2.8 GB, in the Icarus reset
check of the SD deframer.

Register header
---------------

``make regs-header`` compiles ``sw/msn_fec_regs.h`` with the system C
compiler and compares every address, field, reset value, interrupt bit and
counter index with the constants of ``msn_pkg`` and ``msn_regs`` and with the
register tables of the interface specification. A missing or extra register,
field or macro fails.
