# Messina-FEC

Messina-FEC is a line-side forward error correction and framing block for a
400 Gb/s coherent DSP, written in SystemVerilog for one clock near 450 MHz on
ASAP7. The HD build (`msn_fec_hd`) carries a hard-decision staircase code
with overhead from 4.3% to 19.1% on a 1,280-bit line. The SD build
(`msn_fec_sd`, a product code with Chase-Pyndiah decoding at 200 Gb/s) shares
the framer and client side and has its own top module on a line of 640
three-bit soft samples.

```
                 +-------------------------- msn_fec_hd ---------------------------+
 client TX  ---> | tx_ingress -> frame_builder -> hd_encoder -> tx_gearbox         | ---> line TX
 AXI4-Stream     |  (FIFO)      (header, OH,     (staircase    (any bit offset)    |      1280 b
 1024 b          |               slots, scrambler) parity)                         |
                 |                                                                 |
 client RX  <--- | rx_egress  <-- hd_decoder  <-- rx_deframer <-- rx_aligner      | <--- line RX
 (no ready)      |  (descramble,   (window, synd.  (header code,  (hunt, presync,  |      1280 b
                 |   slots, FIFO)  store, engines, chain, drain)   sync, rotation) |
                 |   prbs_checker  scheduler)                                      |
                 |                                                                 |
 APB, irq   <--> | regs (shadow/commit, status, irq)   perf_mon (64-bit counters) |
                 +-----------------------------------------------------------------+
```

The SD build has the same structure with `sd_encoder` and `sd_decoder` in place
of the HD encoder and decoder, a 640-bit transmit line and a receive line of
640 soft samples (1,920 bits).

The interface, line format and register map are specified in
`doc/interface.rst`. The review of the plan and the tests that cover each
finding are in `doc/design_review.rst`, the tests in `doc/test_plan.rst` and
the open points in `doc/known_issues.rst`.

## Features

Working in the HD build:

- Client AXI4-Stream ingress with a 512-word elastic FIFO and per-frame payload
  counts `C = min(level, S, C_max)` spread over the slots by sigma-delta.
- Frame builder: 128-bit header with the alignment word and a 3-error
  correcting field code, 256-bit overhead (payload count, alarms, BIP-8,
  configuration echo, user field), frame-synchronous x^23 + x^18 + 1
  scrambler, PRBS31 payload, hitless mode change with eight drain frames.
- Staircase encoder for every m in 256..512 (step 64) and t in 2..4, one beat
  of up to 2,048 bits per cycle.
- Transmit gearbox packing frames back to back into 1,280-bit words at any
  bit offset, with underrun detection.
- Receive aligner over all 1,280 bit offsets and four carrier rotations with
  hunt, presync over the five frame lengths, sync, flywheel and loss.
- Receive deframer (header decode and prediction, chain and drain tracking)
  and egress (descrambler, overhead, payload extraction, elastic FIFO).
- APB register block with shadowed configuration committed at frame
  boundaries, soft resets per direction, interrupts, and 64-bit counters read
  through a snapshot.
- HD decoder in the receive path: the closed-form component decoder engine
  (t up to 4, 10 cycles), the engine array with the per-decode conflict
  record (a decode overtaken by agreeing commits commits its other
  positions) and the 16-cycle commit bus, the window store with flip planes
  banked by index mod 128 and the output band (`doc/hd_window.rst`), the
  syndrome store with its crossing updates, and the scheduler (slot order,
  pair existence, period flywheel at loss, output at a fixed offset from the
  block's own frame start, W applied with an empty window). The decoded
  output, `o_rx_tuser` and the counters match the slot-level reference model
  bit for bit in the decoder tests.
- Fixed receive latency per mode, reported in `LATENCY`.
- Blocks whose header failed to decode are delivered marked uncorrectable,
  and a block's output waits for the header decision of the frame that
  opened its period.
- Receive mode recovery when the drain countdown is lost at one m.
- PRBS31 checker on the receive payload with lock and loss of lock, and a
  test that compiles `sw/msn_fec_regs.h` and compares it with the RTL's
  register map and the specification.

In the SD build:

- The product-code encoder and the Chase-Pyndiah engine (16 test patterns,
  14-cycle pipeline, one line per cycle), both bit-exact against the reference
  model (`doc/sd_decoder.rst`).
- The SD decoder: three soft block buffers of 16 x 16 tiles banked on the
  diagonal, so 16 rows or 16 columns are read per cycle with a 2-cycle
  turnaround, two blocks decoded in alternation over six half-iterations with
  16 engines, an output buffer, overrun handling and the block checks. Its
  testbench matches the model bit for bit and measures 416 cycles from frame
  start to the first decoded beat for every block.
- The SD top level `msn_fec_sd`. The deframer carries the three bit planes of
  the soft samples and reads the header from the sign plane, and the egress,
  latency counter, builder and register block take the SD parameters.

The SD decoder testbench and the SD top-level tests run in `make test`
against the real decoder. `doc/known_issues.rst` lists every open point and
weakness of both builds.

## Running

The test command is `make lint test elab`, followed by `make mutants` and
`make formal` side by side (`.ci/run` runs them all and installs the Python
packages it needs). Tools: Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys and eqy with yices and Bitwuzla, Python 3.11 with NumPy, galois
and pytest.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the HD build and the SD top, both on the SD encoder and engine |
| `make test` | model self-tests (pytest), unit testbenches, top-level tests of both builds with the Python checkers, the register header check |
| `make elab` | Yosys elaboration of the HD top (64 engines, with the engine, conflict record, syndrome group and window flip plane as black boxes checked once each; 4 minutes, 5.0 GB), the SD top (the 16 engines as black boxes) and the SD units, with checks for latches, loops, undriven and multiply driven nets |
| `make test-sd`, `make lint-sd`, `make elab-sd` | the SD decoder testbench and SD top-level tests, the Verilator lint and the Yosys elaboration of the SD top, each also part of `make test`, `make lint` or `make elab` |
| `make longrun` | 50,000 looped-back frames at m = 256 with the default tolerance, failing on any loss of frame (outside CI) |
| `make mutants` | the planted-fault table `dv/mutants/mutants.tsv` against its tests |
| `make formal` | SymbiYosys proofs of the syndrome store, the transmit ingress, the egress FIFO and the beat queue at small sizes, with the same properties as SVA in Verilator under random traffic |
| `make coverage` | every list of `make test` again with line, branch and cover-point coverage, failing below 90% or on a missed cover point (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis and layout in the OpenROAD flow (outside CI) |

HD top-level tests build the product configuration with 64 engines. The SD
builds verilate the Chase-Pyndiah engine once as a hierarchical block
(`rtl/msn_sd_sim.vlt`) for its 16 instances. Built flat, the SD decoder gave
352 MB of C++ and took 40 minutes or more to compile at `-O0`. The SD build
figures are in the table below.

| SD build (Verilator 5.052, default `-Os`, `-j 8`, shared machine) | Front end | Peak memory | C++ | Total |
|---|---:|---:|---:|---:|
| `tb_msn_sd_decoder` flat, before | 12 min 13 s | 4.8 GB | 352 MB | over 40 min at `-O0` |
| `tb_msn_sd_decoder` hierarchical, after | 11 s and 23 s for the engine | 0.54 GB | 31 MB and 27 MB for the engine | 3 min 24 s |
| `tb_msn_fec_sd` hierarchical, after | 107 s and 20 s for the engine | 0.57 GB | 39 MB and 27 MB for the engine | 3 min 28 s |
| SD top lint (`make lint-sd`) | 95 s and 19 s for the engine | 0.50 GB | | 2 min 5 s |

The totals after the change reused the engine objects through ccache
(`OBJCACHE=ccache`). Without the cache, and before the buffer transposes were
rewritten, the hierarchical builds took 7 min 43 s (decoder testbench) and
8 min 52 s (SD top) with a peak of 0.67 GB. The decoder testbench runs about
9,000 cycles in 20 s of CPU time, and an SD top-level test of 100 frames takes
about 40 s of CPU time.

The HD window at m = 512 holds 7.08 Mbit of SRAM in 2,368 `fakeregfile_128x64`
macros and 274 kbit of flops, against the 2 Mbit of received bits that eight
blocks need. It has nine block slots because the arriving block is written
into the slot being output, and each slot is kept three times: the received
bits stay unmodified, so corrected ones and zeros are counted exactly, and the
row and column flips have planes of their own, banked so that every flip of a
slot commits in one cycle while the output reads a column tile per cycle
(`doc/hd_window.rst`, Memory budget).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transmit client rate, every HD mode, 20 back-to-back frames | 400 Gb/s, no FIFO overflow, no line underrun | 400 Gb/s in all 15 modes, `o_tx_tready` never low, 0 underruns; peak ingress level 62 words (m = 256) to 195 words (m = 512) of 512 | `make test` (`tx_rate_*`) |
| Payload count after a 500-cycle line stall | C <= C_max | every frame within C_max, 0 underruns after the stall | `make test` (`tx_stall`) |
| Lock time from any offset and rotation | 3 frames | 1.03 frames (m = 512), 1.15 frames (m = 256, t = 4), worst over 4 rotations and 12 offsets | `make test` (`rx_lock_*`) |
| Loss of frame | after 5 bad alignment words | on the fifth, not the fourth | `make test` (`rx_case_loss5`) |
| No false loss of frame, `RX_CFG.TOL` = 6, m = 256 | none | 0 losses in 50,000 frames at a BER of 1e-4 and at 2e-2 | `make longrun` |
| Decode drop rate of the conflict rule (DR-11), engine array unit test, 16 engines, seeds 1 to 5 | reported | 0 to 0.03% in pass order, 1.0% to 6.2% in a random slot order that reissues recent slots (24.8% to 28.3% under the earlier rule) | `make test` (`tb_msn_hd_engine_array`) |
| HD engine latency | L_D <= 16 cycles issue to commit | engine 10 cycles | `make test` (`tb_msn_hd_engine`) |
| Receive latency, fixed per mode (W = 7, two passes, 64 engines) | <= (W+1) T + 256 cycles | the same for every frame, equal to `LATENCY`, within the limit in every mode (latency table below) | `make test` (`rx_latency`, `rx_latency_256_4`, `rx_rate_*`) |
| HD decoded output against the model, 100 frames per mode at 64 engines, W = 7, two passes | bit for bit, three error rates per mode | middle rate of all 15 modes: bit for bit, words, `o_rx_tuser` and every counter. Lowest and highest rates: bit for bit in all 30 runs, no uncorrectable block at the lowest rates and 16 to 104 uncorrectable blocks at the highest | `make test` (`dec_<m>_<t>_<rate>`), `make test-dec-full` |
| HD rate and latency at 64 engines, all 15 modes, W = 7, two passes | 400 Gb/s, no FIFO overflow, no line stall, fixed latency <= (W+1) T + 256 | 400 Gb/s in every mode, `o_tx_tready` never low, no underrun, words bit for bit with the model, latency per mode in the table below | `make test` (`rx_rate_*`) |
| HD rate and latency at 64 engines, the 12 modes with m = 320 to 512, W = 8, two passes | 400 Gb/s, no FIFO overflow, no line stall, fixed latency <= (W+1) T + 256 | 400 Gb/s in every mode, `o_tx_tready` never low, no underrun, words bit for bit with the model, latency per mode in the table below | `make test` (`rx_rate_w8_*`) |
| Decoder corner cases at 64 engines (DR-1, DR-2 twice, DR-5 with the stored-syndrome checker, miscorrection into the outgoing block) | bit for bit with the model | bit for bit; DR-1 stress (m = 256, W = 5, 3 passes, 6e-3) drops 3,805 of 30,946 decodes under the agreeing conflict rule, against 46% under the earlier rule | `make test` (`dec_dr*`, `dec_miscorrect`) |
| Receive findings at 64 engines: t rise at one m with corrupted headers, split new-mode header with a long gap, loss declared at a frame, lost countdown at one m with line errors at 1e-3 | as the specification, bit for bit with the model | bit for bit; every new-mode block that leaves before the switch carries `o_rx_tuser`; words, `o_rx_tuser` and counters match the model through both recovery rules with the engines correcting | `make test` (`rx_mode_t_rise`, `rx_mode_split_header`, `rx_case_loss_block`, `rx_mode_lost_noisy`) |
| Configuration limit at 64 engines, every m | the set at the limit runs, one step above is rejected | as required, traffic and active set untouched by the rejected commit | `make test` (`rx_cfg_limit_<m>`) |
| SD client rate, 20 back-to-back frames at 126.7 cycles | 200 Gb/s, no FIFO overflow, no line stall | 199.7 Gb/s taken, `o_tx_tready` never low, 0 underruns, every word delivered once and in order (longest transit 598 cycles); 200.0 Gb/s over 100 frames in the decoding tests and 199.9 Gb/s with frames 124 cycles apart | `make test` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`) |
| SD latency, word holding the first block sample to the first client word | fixed, at most 3 T + 256 = 628 cycles | 426 to 429 cycles, the same for every block with the same first data slot, `LATENCY` read back equal | `make test` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`, `sd_prbs`) |
| SD decoder latency, frame start at the decoder to first decoded beat | fixed | 416 cycles for every block at frame spacings of 124 and 126.7 cycles, seeds 1 to 3 | `make test` (`tb_msn_sd_decoder`) |
| SD decoded output against the model, 100 frames at Eb/N0 of 5.0, 4.35 and 3.0 dB | bit for bit | bit for bit, words, `o_rx_tuser` and counters; 0, 55 and 107 of 107 output blocks uncorrectable | `make test` (`sd_dec_*`) |
| SD lock time from 8 offsets at 0 and 180 degrees | 3 frames | 1.05 frames at most | `make test` (`sd_lock`) |
| SD overrun, 3 frames at full line rate | counted, blocks passed on undecoded and marked | 3 overruns counted with `IRQ_STATUS.SD_OVERRUN`, the 3 blocks delivered as hard decisions with `o_rx_tuser`, output and counters bit for bit with the model | `make test` (`sd_overrun`) |
| SD loss and relock with blocks in the decoder | loss on the fifth bad word, earlier blocks delivered | loss 630 cycles after a 3-sample slip, relock, `CNT_LOF` = 1, output, BIP-8 errors and counters bit for bit with the model | `make test` (`sd_loss`) |
| SD resets in mid-traffic (power-on, TX soft, RX soft, RX soft after an uncorrectable burst) | an APB access and a client word in the first cycle after each | an APB setup phase and a client handshake in the first cycle after each reset; after `i_rst_n` relock and every later word in order; after `RX_SRST` output and counters bit for bit with the model, also with two uncorrectable blocks of the burst in the decoder at the reset; after `TX_SRST` one loss of frame, relock and the words from the relock on in order | `make test` (`sd_rst_por`, `sd_tx_srst`, `sd_srst`, `sd_burst_srst`) |
| SD PRBS31 end to end, 20 frames at 5.0 dB | no error | 1,650 PRBS31 words, the checker locked, 0 errors and no loss of lock, output and counters bit for bit with the model | `make test` (`sd_prbs`) |
| HD window band fill, worst legal configuration per m at 64 engines | each band complete before its first beat | slack 0 in band 0 for every m, the derived bound, at every start phase | `make test` (`tb_msn_hd_window`, also run at 16 engines) |
| Clock | 450 MHz on ASAP7 | met before placement by every HD unit with figures in the Synthesis tables (worst slack 84 ps, engine array) and by every SD unit (worst slack 576 ps, SD decoder, from the soft reset input to `o_lof_frame`). The SD buffers, output unit and decoder meet it with 1,259, 844 and 576 ps since their macro controls are registered per group of at most 16 macros. The window plane, band and whole window meet it with 1,185, 675 and 853 ps after pre-placement buffering of the nets into their bank and row models. The store group meets it with 582 ps after it was cut into its index units for ABC and its inputs were buffered, and the store without its commit unit with 597 ps. The commit unit and the full top have no timing figures | `make synth` |

### Build cost of the HD top-level testbench

The 64-engine testbench (`make test`, target `build/top/Vtb_msn_fec_hd`) keeps
loops of more than 16 iterations as loops (`--unroll-count 16`), compiles its
C++ at `-O1` and verilates the engine once as a hierarchical block
(`rtl/msn_hd_sim.vlt`), whose library the 64 instances share. The engine has
no parameters, because Verilator 5.052 compiles a parameterized hierarchical
block again for every instance. The rows marked `.ci/run` were measured in dry
runs of `.ci/run` on a clean clone, beside the SD builds, the others on the
shared 8-core machine with other builds running.

| Build | Verilator | Generated C++ | C++ compile | Simulation |
|---|---|---|---|---|
| Loops fully unrolled, `-Os` | 8.5 min, 5.7 GB | 648 MB in 910 files | 50 min on three jobs (earlier run), 53 min at eight jobs on the loaded machine | `regs_reset` in 5.2 s |
| `--unroll-count 16`, `-O0` | 13.5 min at a load of 15 to 19, 3.9 GB | 330 MB in 329 files | 3.8 min for 246 files at eight jobs | `regs_reset` in 27 s |
| `--unroll-count 16`, `-O1` (`.ci/run`) | 11 min, 3.9 GB | 330 MB | 10.3 min on one job | `regs_reset` in 3.4 s |
| Engine as a hierarchical block, `-O1` (`.ci/run`) | 8.4 min, 1.6 GB, after 0.5 min for the engine | 230 MB in 185 files, and 2.6 MB in 11 files for the engine | 8.4 min at eight jobs | `regs_reset` in 2.4 s (shared machine) |
| Each test task in its own `fork`, `-O1` | 3.4 to 3.8 min, 1.7 GB | about 250 MB, largest file 5.9 MB | 2.0 to 5.3 min at eight jobs | unchanged |

Before the last row the test sequence was one function of about 19 MB of C++,
because Verilator inlines every task it reaches, and its serial compile set
the build time (20.6 minutes on the loaded machine). Each test task of the
selection `case` now runs in a `fork` of its own, so Verilator emits 22
coroutines that compile in parallel, the largest 2.7 MB (`irq`). Built with
`/usr/bin/time -v` on the shared machine without ccache, the target
`$(BUILD)/top/Vtb_msn_fec_hd` took 8 min 55 s against 20 min 37 s for the
same tree before, and 6 min under a lower load, at a peak of 1.7 GB. Every
`sim.log` of the 118 tests matched the earlier build apart from the
`$finish` line and speed figures, and every dump file was byte for byte the
same. Per file, `-O1` compiles about a third slower than `-O0` and five times
faster than `-Os`. The conflict record, the syndrome group and the window
plane are still compiled per instance (Known issues, Weaknesses).

`.ci/run` starts the three product-size builds first, with lint, the unit
testbenches and the model tests beside them at a lower priority, then runs the
top-level tests of both builds together with the elaboration, and
`make mutants` and `make formal` last. The unit testbenches compile at `-O1`,
which brought the engine array testbench from 23 to 13 minutes on two jobs. Verilator 5.052
gives the two outputs of a hierarchical block two separate targets of one
make rule, so a parallel build could verilate the SD engine twice at once and
compile a header that the other run was still writing. This failed the SD top
build in one dry run. The builds with hierarchical blocks now verilate
without `--build`, which verilates each block once, and run the generated
makefile afterwards.

A dry run of `.ci/run` on a clean clone with an empty HOME passed in 45.6
minutes (2,738 s) on the 8-core machine with no other work running, at a peak
use of the machine of 17.8 GB, about 3 GB of it before the run. The SD top
testbench was ready after 3.5 minutes and the HD top testbench after 7.5, and
lint, the unit testbenches and the model tests ended after 10.5. The 118 HD
and 21 SD top-level tests and the elaboration ended after 27 minutes. The last
19 minutes ran `make mutants` (45 killed, 7 proved equivalent, 1 waived,
0 unresolved), with `make formal` beside it for its first 6 minutes. An
earlier run of CI on this machine ran out of disk in `make mutants`, because
every row kept its copy and builds (13 GB for the table). The runner now
removes them once a row has its verdict and keeps the row's logs, and the
table took at most 2.7 GB in a dry run.

### HD latency per mode

Measured by `make test` (`rx_rate_*` and `rx_rate_w8_*`) at 64 engines and
two passes, from the line word holding frame bit 128 to the first client word,
on every frame of 24. W = 8 with two passes is legal from m = 320 on. The
value is the same for every frame with the same first data slot and differs
by one cycle between slots, so the range is given. `LATENCY` read back equal
to the measured value.

| m | t | W | passes | cycles | limit (W+1) T + 256 |
|---|---|---|---|---|---|
| 256 | 2, 3 | 7 | 2 | 421 to 423 | 666 |
| 256 | 4 | 7 | 2 | 421 to 424 | 666 |
| 320 | 2, 3, 4 | 7 | 2 | 626 to 628 | 896 |
| 384 | 2, 3, 4 | 7 | 2 | 871 to 872 | 1,178 |
| 448 | 2, 3, 4 | 7 | 2 | 1,166 to 1,167 | 1,511 |
| 512 | 2, 3, 4 | 7 | 2 | 1,500 to 1,501 | 1,895 |
| 320 | 2, 3, 4 | 8 | 2 | 707 to 708 | 976 |
| 384 | 2, 3, 4 | 8 | 2 | 987 | 1,293 |
| 448 | 2, 3, 4 | 8 | 2 | 1,324 | 1,668 |
| 512 | 2, 3, 4 | 8 | 2 | 1,706 | 2,100 |

## Synthesis

`make synth` synthesizes each unit on its own with the Yosys step of the OpenROAD
flow (`read_slang`, `syn/config.mk`) and times the netlist with OpenSTA at the ASAP7
slow corner (RVT, SS) against a 2,220 ps clock. Clocks are ideal, and inputs and
outputs each take 30% of the period (`syn/constraint.sdc`). The timing run
(`syn/sta.tcl`) applies the input share as one path delay limit of 70% of the
period from all data inputs, which gives each input path the same slack as an
input delay. OpenSTA keeps a search tag for every input delay, and its search
time grows with the square of their number, so units with tens of thousands of
input bits did not finish. The reset input is left
out because its net is buffered only at placement. RAM wrappers map to
`fakeregfile_128x64` macros, which are timed from their liberty model. Units take
their product parameters (E = 64). Each unit leaves `timing.rpt` in
`build/syn/<unit>/`, and `build/syn/summary.txt` has one line per unit. The run
takes over an hour, half of it in the encoder.

| Unit | Cells | Flops | Macros | Worst slack (ps) | Worst path | Levels | Worst register-to-register slack (ps) |
|---|---:|---:|---:|---:|---|---:|---:|
| `msn_regs` | 3,314 | 166 | 0 | 464 | `i_paddr` to `o_prdata` | 10 | 1,678 |
| `msn_perf_mon` | 10,245 | 2,321 | 0 | 1,455 | `o_snapshot` register to port | 0 | 1,514 |
| `msn_tx_ingress` | 104,523 | 11,312 | 64 | 377 | `wr_ptr_r` to bank read enable | 11 | 377 |
| `msn_frame_builder` | 176,649 | 19,797 | 0 | 443 | `i_head_valid` to `o_pop` | 10 | 1,099 |
| `msn_hd_encoder` | 802,896 | 59,017 | 0 | 544 | `i_coded_ready` to `o_beat_ready` | 9 | 1,463 |
| `msn_tx_gearbox` | 93,175 | 14,567 | 0 | 824 | `i_srst` to `o_beat_ready` | 2 | 1,685 |
| `msn_rx_aligner` | 123,534 | 10,894 | 0 | 973 | `i_len_update` to `u_ctrl/target_r` | 15 | 1,382 |
| `msn_rx_deframer` | 133,389 | 15,158 | 0 | 829 | `i_frame_pos` to `u_tracker.drain_confirmed_r` | 16 | 867 |
| `msn_rx_egress` | 141,404 | 12,227 | 34 | 728 | `u_fifo/read_ptr_r` to bank read enable | 11 | 728 |
| `msn_hd_engine` | 25,350 | 1,038 | 0 | 560 | `i_synd` to `u_locator/sigma2_r` | 22 | 762 |
| `msn_hd_scheduler` | 6,488 | 862 | 0 | 385 | `i_beat` to `o_ingest_clear` | 13 | 978 |

Cells are standard cells. Every unit above meets 450 MHz before placement. Some
figures deserve a note:

- The encoder stall enable (`i_coded_ready`) reaches all 59,017 flops through a
  buffer tree of about ten levels and arrives with 839 ps of slack. Wire delay
  after placement will take part of that margin.
- The tightest internal paths are the FIFO read enables into the macros
  (`msn_tx_ingress`, `msn_rx_egress`), the header decoder result in the deframer
  (`u_hdr_decoder/o_ok`, 867 ps) and the root-to-position stage of the engine
  (762 ps).
- Some handshakes pass through units combinationally. The encoder passes
  `i_coded_ready` to `o_beat_ready`, and the frame builder passes `i_head_valid`
  to `o_pop`, which goes on into the ingress queue. Added up from the unit
  reports, the longer of these chains takes about 1.1 ns, well inside the period,
  but only a top-level run checks it.

### Large units at product size

The whole HD build does not fit in the 24 GB of the build machine, so every unit
is synthesized at product size on its own. A unit that is too large for one
Yosys run is built from its distinct submodules. `syn/Makefile` lists them for
each unit (`BLACKBOXES_<unit>`), and a black box can have black boxes of its
own. Each one is synthesized once as a unit of its own and kept as a black box
in the parent, and the parent is timed with their netlists linked in, so every
path through their ports is checked. A black box with many instances
(`MODELS_<unit>`) is linked instead as the OpenSTA timing model of its own
netlist (`write_timing_model`), which keeps the delay from each port to its
registers and its combinational arcs. Cells and flops of a parent include every
instance of its black boxes.

The window plane and the band are built from small modules that they repeat
many times, the flip plane bank (`msn_hd_window_bank`, 1,024 in each of the two
planes) and the band row (`msn_hd_window_band_row`, 64 in the band). These are
black boxes with timing models, so ABC maps each of them once. ABC does not see
the pin loads of a black box, so the plane, the band and the whole window drive
them from single small cells. `make synth` therefore also runs OpenROAD
`repair_design -pre_placement` on these three units, which buffers such nets,
and times them again (`repaired.rpt`, `REPAIRED` lines in `summary.txt`). Their
rows give the figures after repair.

These units are left out of the default `UNITS` because of their run time and
memory, and they run by name, for example
`make synth UNITS=msn_hd_syndrome_store`, which builds the black boxes first.
They and their black boxes are synthesized flat, without the SAT-based sharing
pass (`FLAT_ARGS`), because sharing ran for over ten minutes on the array shell
without finishing. They keep the ABC speed script. The area script was tried
and ran out of 8 GB in ABC on a store group and on the window output unit.
Run time and peak memory are those of the Yosys step on a shared machine, which
ran at a load of 15 to 30 on its 8 cores during these runs, so the times are
pessimistic.

ABC does not finish a store group as one module, so the group and the store
shell are cut into slices before technology mapping by their own synthesis
script (`syn/synth_partition.tcl`, selected by `SYNTH_FILES_<unit>`). After the
fine-grained passes, the flat netlist is written out and `syn/partition.py`
gives each cell to the slice whose input cone holds it. A cone ends at the
output ports and at black boxes. Yosys `submod` then moves every slice into a
module of its own, and ABC maps these modules one at a time. The slices are
listed in `SYNTH_PARTITION`:

- the group is cut into its 64 index units (41 bits of each slot register),
- the store shell is cut into the own terms, hit vectors and read select of
  each engine and the check terms of each eight index units.

The slices stay as submodules in the netlist, and the timing run reads them as
they are. The cones were first traced with Yosys `select %ci*`, which rescans
the module for every logic level, and the 64 slices of a group were not done
after 11 minutes. The wires are split into bits before the cut, because with
whole wires as submodule ports a small test group of four index units came out
of ABC with 40% more cells.

| Unit | Black boxes | Cells | Flops | Macros | Worst slack (ps) | Worst path | Yosys time | Yosys peak memory |
|---|---|---:|---:|---:|---:|---|---:|---:|
| `msn_hd_conflict_record` | none | 83,818 | 0 | 0 | 894 | `i_valid` to `o_record`, 30 levels | 59 min | 1.3 GB |
| `msn_hd_engine_array` | `msn_hd_engine` (model), `msn_hd_conflict_record` | 3,102,522 | 118,151 | 0 | 84 | `i_flush` to `slot_record` of record 1, 34 levels (register to register 682) | 25 min | 3.0 GB |
| `msn_hd_synd_group` | none | 667,427 | 23,616 | 0 | 582 | `i_cross_column_enable` to a slot register, 21 levels, after repair with input buffers (register to register 1,896) | 23 min | 2.4 GB |
| `msn_hd_synd_commit` | none | 1,606,750 | 16,043 | 0 | | not timed: the timing run ran out of 7 GB | 37 min | 3.5 GB |
| `msn_hd_syndrome_store` | `msn_hd_synd_group` (model), `msn_hd_synd_commit` (pins only) | 6,122,955 without the commit unit, 7,729,705 with it | 194,308 without, 210,351 with | 0 | 597, commit unit not timed | `i_ingest_row` to a column coefficient register of the ingest unit, 24 levels, after repair (register to register 726) | 15 min for the shell | 1.6 GB |
| `msn_hd_window_bank` | none | 607 | 104 | 1 | 1,186 | `i_commit_rd` to `valid_r`, 11 levels (register to register 1,853) | 7 s | 0.16 GB |
| `msn_hd_window_plane` | `msn_hd_window_bank` (model) | 631,057 | 106,508 | 1,024 | 1,185 | `i_clear_slot` to a bank clear input, 6 levels (register to register 1,721) | 11 s | 0.21 GB |
| `msn_hd_window_band_row` | none | 20,153 | 1,024 | 0 | 1,139 | `i_land_band` to a band register, 10 levels (register to register 1,942) | 43 s | 0.17 GB |
| `msn_hd_window_band` | `msn_hd_window_band_row` (model) | 1,290,293 | 65,594 | 0 | 675 | `i_release` to `o_col_fill_en`, 5 levels (register to register 1,573) | 1.5 min | 0.25 GB |
| `msn_hd_window_out` | none | 290,540 | 13,023 | 0 | 885 | `row_r` to `o_release`, 13 levels (register to register 1,049) | 11 min | 1.1 GB |
| `msn_hd_window` | `msn_hd_window_plane`, `msn_hd_window_band`, `msn_hd_window_out` | 3,352,282 | 306,544 | 2,368 | 853 | `u_out/row_r` to the fill read enable of a column plane bank, 30 levels (register to register) | 22 min | 3.3 GB |

Notes on these units:

- The conflict record is combinational and sits between registers of the
  array. It has a clock port for its assertions only, and `syn/sta.tcl` gives
  no port budget to a unit without registers or timing models, so its slack is
  the period minus its delay of 1,326 ps. The slack of 894 ps was measured by
  the timing command of `make synth UNITS=msn_hd_conflict_record`, run outside the target
  on the existing netlist without a new Yosys run (17 s, 0.45 GB). The array
  times it again from register to register.
- The engine takes its 4-bit tag from the scheduler package. Its row in the
  first table was measured again with `make synth UNITS=msn_hd_engine` and came
  out the same (6 minutes and 0.2 GB on the loaded machine).
- The array shell alone has 222,931 cells and 51,719 flops (158,404 and 46,594
  in the earlier hand-timed run), and the rest are its 64 engines and 15
  conflict records. The worst path is the flush input, with its 30% port
  budget, through a conflict record, and it meets the period by 84 ps. The
  timing run took 7 minutes at 5.8 GB.
- The syndrome store in one piece ran out of its 8 GB limit after 4.5 minutes
  in the coarse passes (6.7 GB resident). Its index units are built as eight
  groups of 64 (`msn_hd_synd_group`), each with 23,616 flops of stored
  syndromes and its own crossing map, and the group is the black box. As one
  module, the group did not finish ABC in 40 minutes with the speed script, and
  the area script ran out of 8 GB. Cut into its 64 index units, it took
  17 minutes in ABC (about 9,600 cells per unit). Before its inputs were
  buffered it met the period by 488 ps, from `i_clear` to a slot register.
- The store shell first ran out of its 7 GB limit in the fine-grained passes,
  before it could be cut. The commit unit (`msn_hd_synd_commit`) is the large
  part, with 1,024 alpha-power tables (64 engines, four flips, four
  syndromes), so it is now a black box of the store and is synthesized on its
  own. The shell and the commit unit are cut at the word level
  (`syn/synth_slices.tcl`), and each batch of slices is mapped in a Yosys run
  of its own (`syn/synth_slice_map.tcl`), two at a time. The commit unit maps
  with a single round of the speed script (`syn/abc_slices.script`, 45 s per
  engine against 2.7 minutes for one engine's own terms with the full script),
  so its netlist is less optimized than those of the other units.
- The shell (ingest, selects, read and check logic) came to 747,827 cells and
  5,380 flops before repair. Timed with the eight group models and without
  repair it missed by 9,014 ps, because an unbuffered slot select drives the
  inputs of all eight groups, and with repair of the shell alone by 2,426 ps,
  because a group input pin loads up to 280 fF. With the group inputs buffered
  (`buffer_ports -inputs`) and the shell repaired, the store meets the period
  by 597 ps. The group row is also after this repair, and its model is written
  from the slack of each port in one timing run (`syn/port_model.tcl`, 3.5
  minutes), because `write_timing_model` did not finish a group in 19 minutes.
  On slices of an earlier group netlist the port model matched
  `write_timing_model` within 0.002 ps and 0.0005 fF. It has no hold arcs.
- The store row comes from the steps of `make synth UNITS=msn_hd_syndrome_store`
  run outside the target, with the commit unit as a stub that has pins and no timing
  arcs, because the commit unit's timing run ran out of 7 GB (7.3 GB
  resident). The target itself stops at that step. Every path from the commit
  unit (own terms, hit vectors, scales and slot selects) into the groups and
  the shell is therefore untimed. The group netlist was reused from an earlier
  run of the same recipe on the same RTL, and its time and memory are from
  that run.
- The inverted clear of each slot feeds all 64 index units of a group. It is
  placed in the last slice, where ABC sees one unit of load, so a single
  `BUFx2` drives 324 pins with 548 ps of delay on the worst path of the
  netlist before repair.
- A group built from 64 copies of a module for one index unit was tried, with
  the own terms and hit vectors of the commit unit split per engine in the same
  way. The index unit synthesized in 1.8 minutes to 9,523 cells and 369 flops
  (834 ps of slack, 1,840 ps register to register), and the group of 64 then
  took 12 seconds. The flips of one engine came to 36,093 combinational cells
  (585 ps), so the commit unit holds about 2.3 million cells. Verilator,
  however, repeats the cones that feed every unit, and the C++ of the store
  testbench grew past 700 MB and did not compile in the session, so the split
  is not in the design.
- Figures marked (RTL) are counted from the RTL, not from a netlist.
- A plane bank holds the valid bits, the read pipeline and the macro of one
  bank, and a band row holds row y of both band buffers (1,024 flops) with its
  landing terms. Before the split, the plane reached 6.3 GB in Yosys before
  mapping and was stopped in ABC past 10 GB, and the band was stopped in ABC.
- The output unit takes the rows of a beat from the two aligned groups of eight
  band rows that hold them, instead of selecting each row among all 128. This
  brought its ABC input from 454,529 to 203,462 gates.
- The window rows come from `make synth UNITS="msn_hd_window_plane
  msn_hd_window_band msn_hd_window"`. With one input delay per port, the timing
  run of the output unit took 52 minutes, and that of the plane (66,594 inputs)
  had not finished after 50 minutes. With the single input budget they take
  59 s and 23 s (0.7 GB for the plane). The bank, the band row, the output
  unit and two SD stages gave the same summary lines with both forms of the
  budget, the conflict record gave its 894 ps again, and the bank and band row
  models came out the same.
- Before repair the plane missed the period by 13,781 ps, because the AND5
  cell that decodes a slot drove four clear bits of every bank (4,096 pins,
  2.4 pF), and each write address register drove 1,024 bank pins directly
  (-12,615 ps register to register). The repair inserts 9,447 buffers in 36
  nets. A repair without `-pre_placement`, which only resized cells,
  left the plane at -12,615 ps. The band missed by 396 ps on an inverter that
  drove all 64 band rows, and the repair inserts 178 buffers in 125 nets. The
  two repairs and their timing runs took 1.9 minutes at 1.1 GB.
- The whole window links the netlists of the two planes, the band and the
  output unit with the bank and row models. Before repair it misses by the
  same 13,781 ps in its column plane. Its repair buffers 246,635 nets with
  161,097 buffers, since pre-placement buffering also splits the ordinary
  nets of the output unit and the window shell, and took 7.6 minutes at
  4.4 GB. The timing runs before and after repair took 2.8 and 2.7 minutes.
  The whole `make synth` run of the three units took 52 minutes. The input
  budget was then limited to register inputs and outputs, so that unloaded
  pins are not timed as path ends, and the timing command run again outside the target on
  the netlists of that run gave the same summary lines and total negative
  slack for the plane, the band, their black boxes and the repaired window.
- The RAM wrapper maps every array behind it to `fakeregfile_128x64` tiles
  under `MSN_ASAP7_MACROS`, whatever its size, so nothing reaches the flow's
  memory limit. In the window these are the data plane (8 banks of 576 x 512
  bits, 40 macros each) and the two flip planes (1,024 banks of 36 x 64 bits
  each, one macro per bank). The stored syndromes, the band and the valid bits
  are flops.

### SD units

The SD units run by name, with `make synth UNITS="msn_sd_engine msn_sd_decoder msn_sd_encoder"`
(the list `SD_UNITS`), and read the SD file list. Like the large HD units they
and their black boxes are synthesized flat without sharing and keep the ABC
speed script. The engine is about 483,000 generic cells, so it is built from
its five stage modules as black boxes (`BLACKBOXES_msn_sd_engine`), and its 16
algebra units are linked as the timing model of one algebra netlist. The engine
was not tried in one piece. The decoder links the buffer and output netlists
and takes its 16 engines as the engine model.

The rows below come from the `timing.rpt` rule of `make synth`, run one unit
at a time with a 4 GB address-space limit on a machine with a load of 20 to 30
on 8 cores, so the times are pessimistic. The buffer, output and decoder rows
were measured after their macro controls were registered per group, with a
7 GB limit and two runs at a time. That decoder run linked the engine model of
the earlier run, because the engine RTL has not changed since.

| Unit | Black boxes | Cells | Flops | Macros | Worst slack (ps) | Worst path | Levels | Register to register (ps) | Yosys time | Yosys peak memory |
|---|---|---:|---:|---:|---:|---|---:|---:|---:|---:|
| `msn_sd_eng_select` | none | 33,810 | 2,580 | 0 | 858 | `i_mag` to `level1_r` | 20 | 1,166 | 7.3 min | 2.1 GB |
| `msn_sd_eng_syndrome` | none | 6,228 | 417 | 0 | 962 | `i_lrp` to `o_synd1` register | 13 | 1,918 | 0.4 min | 0.2 GB |
| `msn_sd_eng_algebra` | none | 1,715 | 45 | 0 | 372 | `i_synd1` to `inv_cube_r` | 25 | 1,138 | 0.2 min | 0.2 GB |
| `msn_sd_eng_metric` | none | 42,552 | 861 | 0 | 810 | `i_lrp` to `term_undo_r` | 17 | 1,367 | 4.8 min | 0.5 GB |
| `msn_sd_eng_extrinsic` | none | 172,316 | 8,576 | 0 | 794 | `i_lrp` to `mask_r` | 16 | 1,385 | 33 min | 1.5 GB |
| `msn_sd_engine` | the five stages, `msn_sd_eng_algebra` (model) | 340,151 | 31,343 | 0 | 667 | `i_half` to `soft_r` | 18 | 938 | 3.0 min | 0.8 GB |
| `msn_sd_dec_buffers` | none | 644,953 | 39,822 | 512 | 1,259 | `i_write_ext` to macro write data | 6 | 1,468 | 28 min | 2.3 GB |
| `msn_sd_dec_output` | none | 139,975 | 11,739 | 128 | 844 | `i_decision` to `u_check.row_bad_r` | 14 | 1,156 | 15 min | 1.1 GB |
| `msn_sd_decoder` | `msn_sd_engine` (model), `msn_sd_dec_buffers`, `msn_sd_dec_output` | 6,228,911 | 553,517 | 640 | 576 | `i_srst` to `o_lof_frame` | 8 | 1,143 | 0.2 min | 0.2 GB |
| `msn_sd_encoder` | none | 92,709 | 12,897 | 0 | 631 | `i_coded_ready` to `o_beat_ready` | 6 | 1,609 | 4.8 min | 0.4 GB |

The buffers, the output unit and the decoder hold all the macros of the SD
build. They are listed in `REPAIR_UNITS` in `syn/Makefile`, and for each of
them `make synth` also runs OpenROAD `repair_design` on the Yosys
netlist (`syn/repair.tcl`) and times the result again with the same script.
The figures after repair go to `repaired.rpt` and to a `REPAIRED` line of
`summary.txt`, next to the `SUMMARY` line of the Yosys netlist. Nothing is
placed and the ASAP7 libraries have no wire load model, so only pin loads
count. OpenROAD links a cell only with a LEF view, so `syn/repair.tcl` writes
a pin-only abstract for each timing model it links. The layout flow runs the
same `repair_design` in its resize step after global placement, and its
floorplan step before that only resizes and swaps cells on failing paths. The
figures after repair are therefore the timing that the layout starts from
without wire loads, before any buffer is inserted.

The rows below were measured by the `repaired.rpt` rule that
`make synth UNITS="msn_sd_dec_output msn_sd_dec_buffers msn_sd_decoder"` runs,
on the netlists of the table above. Time and peak memory are those of the
repair and the second timing run together.

| Unit | Buffers inserted | Cells resized | Worst slack (ps) | Worst path | Levels | Register to register (ps) | Time | Peak memory |
|---|---:|---:|---:|---|---:|---:|---:|---:|
| `msn_sd_dec_output` | 0 | 0 | 844 | `i_decision` to `u_check.row_bad_r` | 14 | 1,156 | 1.1 min | 0.8 GB |
| `msn_sd_dec_buffers` | 0 | 0 | 1,259 | `i_write_ext` to macro write data | 6 | 1,468 | 5.1 min | 3.3 GB |
| `msn_sd_decoder` | 0 | 3 | 576 | `i_srst` to `o_lof_frame` | 8 | 1,143 | 7.6 min | 3.8 GB |

Notes on these units:

- Cells and flops of the engine include its stage netlists and 16 algebra
  units. The engine shell alone has 57,805 cells and 18,189 flops, most of
  them the delay line that carries R from stage 1 to stage 13. Its Yosys time
  and memory are those of the shell. The five stage runs add about 46 minutes.
- A stage run on its own gives its inputs the 30% port budget, although every
  stage input comes from a register, in some cases through the absolute value
  of R in the shell. The engine row times these paths end to end. Its worst
  register-to-register path runs from the base syndrome registers into the
  cube inverse of an algebra unit, and its worst path overall is the
  half-iteration input, with its port budget, into the soft input registers.
- Before the change below, the buffer, output and decoder units missed the
  period, each on one cell that drove a net to every macro of a RAM wrapper.
  ABC sizes buffers without the loads of macro pins (5 fF each) or of a black
  box, and `repair_design` inserts no buffer before placement. The worst was
  the gated read valid of the buffers in the decoder, one AND3x1 on the read
  enables of all 512 buffer macros (2.56 pF), with -18,120 ps and -4,790 ps
  after repair. The buffers missed by 2,732 ps on read address bit 0 of 256
  macros, and the output unit by 764 ps on its write slot register, which
  drove a write address bit of all 128 output macros.
- Every RAM of the buffers and each quarter of an output plane now sits
  behind `msn_sd_ram_group`, which registers the enables and addresses of its
  own 6, 10 or 16 macros. The decoder presents these controls a cycle ahead,
  and the buffers register a fill beat and write it a cycle later
  (`doc/sd_decoder.rst`, Block buffers). A macro control pin is driven by one
  flop, or by one AND2 that holds the macros idle in reset, with at most 16
  macro loads (80 fF). Yosys `opt_merge` would merge the copies, which have
  the same inputs, so their `always_ff` blocks carry `(* keep *)`, which
  `read_slang` passes to the flops. The netlists hold all 896 control flops
  of the buffers and all 96 of the output unit.
- The buffers gained 7,047 flops, 6,144 of them the registered fill beat, and
  21,511 cells. The output unit gained 95 flops. The worst path of the buffers
  is now the write-back input through the write rotation to a macro data pin,
  that of the output unit the decision input into the row check, and that of
  the decoder the soft reset input through the schedule to `o_lof_frame`,
  with both port budgets.
- `repair_design` reported slew violations on 64 nets of the buffers, 16 of
  the output unit and 83 of the decoder. It resized 3 cells of the decoder
  and nothing else, and inserted no buffer, so every figure after repair
  equals that of the Yosys netlist. The buffering of the layout flow has not
  been run on these units. `repair_design -pre_placement`, tried outside the target on
  the output unit before the change, rebuffered the whole netlist (12,852
  buffers on 81,823 nets), so the flow does not use it.
- Cells and flops of the decoder include its 16 engines, the buffers and the
  output unit. The shell alone has 1,567 cells and 468 flops.
- Like the HD encoder, the SD encoder passes `i_coded_ready` to
  `o_beat_ready` combinationally, so its worst path takes both port budgets.

## Notes

- `make pnr` lays out the blocks listed in `syn/Makefile` one at a time from
  one config and SDC, because the full HD build is several million cells
  (`make pnr BLOCKS=msn_regs` runs one). `msn_regs` has been laid out at 30%
  core use, because its 1,353 ports need the longer die edge. Every net was
  routed with no router DRC violation, and the routed design has setup slack
  of 192 ps at the slow corner (WC) and 507 ps at the fast corner (BC), and
  hold slack of 3 ps (WC) and 5 ps (BC), read from `6_final.odb` and its
  parasitics. Detailed routing took 17 minutes and 3.1 GB on two threads, and
  ran out of a 4 GB limit on eight. The other blocks have not been laid out.
  `make synth` has been run on the units in its tables.
