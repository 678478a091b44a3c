# Messina-FEC

Messina-FEC is a line-side forward error correction and framing block for a
400 Gb/s coherent DSP, written in SystemVerilog for one clock near 450 MHz on
ASAP7. The HD build (`msn_fec_hd`) carries a hard-decision staircase code
with overhead from 4.3% to 19.1% on a 1,280-bit line. The SD build
(`msn_fec_sd`) carries a product code with Chase-Pyndiah decoding at
200 Gb/s on a line of 640 three-bit soft samples. Both share the framer and
the client side.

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

The SD build has the same structure with `sd_encoder` and `sd_decoder` in
place of the HD encoder and decoder, a 640-bit transmit line and a receive
line of 640 soft samples (1,920 bits).

## Features

Release 1.0 contains both builds. `BUILD_ID` reads the build (0 HD, 1 SD),
the number of decoder engines (64 HD, 16 SD) and the version 1.0.

Both builds:

- Client ingress with a 512-word elastic FIFO and per-frame payload counts
  `C = min(level, S, C_max)`, spread over the slots by sigma-delta.
- Frame builder with the 128-bit header (alignment word and a field code
  that corrects three errors), 256-bit overhead (payload count, alarms,
  BIP-8, configuration echo, user field), the frame-synchronous
  x^23 + x^18 + 1 scrambler, a PRBS31 payload and hitless mode change with
  eight drain frames.
- Transmit gearbox that packs frames back to back at any bit offset, with
  underrun detection.
- Receive aligner over every bit offset and four carrier rotations, with
  hunt, presync, sync, flywheel and loss of frame.
- Receive deframer and egress (descrambler, overhead, payload extraction,
  elastic FIFO), with a fixed latency per mode reported in `LATENCY`.
- PRBS31 checker with lock and loss of lock.
- APB register block with shadowed configuration committed at frame
  boundaries, soft resets per direction, interrupts, 64-bit counters read
  through a snapshot, and the C header `sw/msn_fec_regs.h`.

HD build:

- Staircase encoder for every m in 256..512 (step 64) and t in 2..4.
- Decoder with 64 closed-form component engines (t up to 4, 10 cycles), the
  per-decode conflict record and a 16-cycle commit bus, the window store with
  flip planes banked by index mod 128, the syndrome store and the scheduler.
  The window W and the number of passes are set per mode within the
  configuration limit.
- Blocks whose header failed to decode are delivered marked uncorrectable,
  and the receiver recovers the mode when the drain countdown is lost at one
  m.

SD build:

- Product-code encoder.
- Decoder with 16 Chase-Pyndiah engines (16 test patterns, 14-cycle
  pipeline, one line per cycle), three soft block buffers banked on the
  diagonal, two blocks decoded in alternation over six half-iterations, and
  overrun handling that passes a block undecoded and marked.

## Measured results

The targets are those of the requirements. The known issues list every
target that is missed or only partly measured. `make regress` runs every
top-level test, those of `make test` included.

| Target | Measured | Make target |
|---|---|---|
| HD: 400 Gb/s of client payload in every mode at two or more passes, 20 back-to-back frames, no FIFO overflow, no line stall | 400 Gb/s sent in all 15 modes, `o_tx_tready` never low, 0 underruns, peak ingress level 66 words (m = 256) to 198 words (m = 512) of 512. 400 Gb/s received at 64 engines and two passes in all 15 modes at W = 7 and in the 12 modes with m = 320 to 512 at W = 8, no underrun, words bit for bit with the model | `make regress` (`tx_rate_*`, `rx_rate_*`, `rx_rate_w8_*`) |
| SD: 200 Gb/s at six half-iterations | 199.7 Gb/s taken over 20 back-to-back frames at 126.7 cycles, `o_tx_tready` never low, 0 underruns, every word delivered once and in order (longest transit 612 cycles). 200.0 Gb/s over 100 frames in the decoding tests, 199.9 Gb/s with frames 124 cycles apart | `make regress` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`) |
| HD latency fixed per mode, identical for every error pattern, at most (W+1) T + 256 cycles, reported per mode | fixed per mode and first data slot, equal to `LATENCY`, within the limit in every mode (table below) | `make regress` (`rx_latency`, `rx_latency_256_4`, `rx_rate_*`, `rx_rate_w8_*`) |
| SD latency fixed, at most 3 T + 256 = 628 cycles | 426 to 429 cycles, the same for every block with the same first data slot, `LATENCY` read back equal | `make regress` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`, `sd_prbs`) |
| Lock within 3 frames from any bit offset and rotation | HD 1.03 frames (m = 512) and 1.15 frames (m = 256, t = 4), worst over 4 rotations and 12 offsets. SD 1.05 frames at most from 8 offsets at 0 and 180 degrees | `make regress` (`rx_lock_*`, `sd_lock`) |
| Loss of frame after 5 bad alignment words | HD on the fifth, not the fourth. SD 630 cycles after a 3-sample slip, then relock with `CNT_LOF` = 1. No false loss in 50,000 frames at BERs of 1e-4 and 2e-2 with `RX_CFG.TOL` = 6 (m = 256) | `make regress` (`rx_case_loss5`, `sd_loss`), `make longrun` |
| HD output and counters bit for bit with the model, 100 frames at three error rates per mode | At 64 engines, W = 7 and two passes, bit for bit at the middle rate of all 15 modes (words, `o_rx_tuser` and every counter) and in all 30 runs at the lowest and highest rates, with no uncorrectable block at the lowest rates and 16 to 104 uncorrectable blocks at the highest | `make regress` (`dec_<m>_<t>_<rate>`, with `dec_256_4_6e3` also in `make test`) |
| SD output and counters bit for bit with the model, 100 frames at three error rates | bit for bit at Eb/N0 of 5.0, 4.35 and 3.0 dB, words, `o_rx_tuser` and counters, with 0, 55 and 107 of 107 output blocks uncorrectable | `make regress` (`sd_dec_*`) |
| Stored syndromes equal the recomputed syndromes, proved at GF(2^4) and m = 8 | proved by k-induction (depth 6) against a running sum of syndrome contributions at GF(2^4), M_MAX = 8, E = 2 and T_MAX = 2. The step to the recomputed syndrome is checked in simulation only | `make formal` |
| 90% of RTL lines and branches, every cover point of the test plan | lines 2,653 of 2,658 (99.8%), branches 1,131 of 1,139 (99.3%), 52 of 52 cover points, over the unit runs and the CI lists (86 runs) | `make test` |
| 30 mutants, each killed or proved equivalent, at most two waived | 55 rows over 19 units, every row killed or proved equivalent except M45, which is waived | `make mutants` |
| 450 MHz on ASAP7, full-size design synthesized and timed | met before placement with the block reset timed by every unit of both builds and by both tops, where `make synth` fails a unit on negative or missing slack. The HD top meets it by 486 ps (14.8 M cells) and the SD top by 513 ps, with every path between units timed through the timing models of the units (Implementation, Synthesis) | `make synth UNITS=msn_fec_hd`, `make synth BUILD_SD=1 UNITS=msn_fec_sd` |
| Layout of each block at both corners with every net routed, no router DRC violation and no negative slack | unit by unit, with `make pnr` failing a block on a negative slack, a router violation, an unrouted net or a flow error. The register block, performance monitor, scheduler, HD engine, SD algebra stage, SD syndrome stage, SD select stage, window bank, window band row and store index unit pass it. Two blocks fail it, so `make pnr` fails: global routing of the SD metric stage ends with congestion, and the conflict record stops in floorplan repair. The large units and both tops are not laid out (Implementation, Layout) | `make pnr` |
| Synthesized netlist passes a top-level test and leaves reset from X with every control output known | 13 HD and 16 SD unit netlists (up to 263,811 cells) run in place of their RTL in `rx_rate_256_2`, `dec_256_2_2e3`, `sd_rate_200g` and `sd_dec_4p35`, which pass against the model, and leave reset from X with their control outputs known. The HD encoder, the large decoder units and the shells stay RTL (test plan, Netlist test). | `make gls` |

### HD latency per mode

Measured by `make test` (`rx_rate_*` and `rx_rate_w8_*`) at 64 engines and
two passes, from the line word holding frame bit 128 to the first client
word, on every frame of 24. The value differs by one cycle between first
data slots, so a range is given. A frame whose bit 128 falls in the line word
after its header bit 0 reads one cycle less, and a single value in the table
is that of the other frames. `LATENCY` reads back the measured value. W = 8
with two passes is legal from m = 320 on.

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

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
and eqy with yices and Bitwuzla, and Python 3.11 with NumPy, galois and
pytest. `make synth`, `make pnr` and `make gls` need the OpenROAD flow with
the ASAP7 platform, and `make gls` also needs Icarus Verilog.

The CI run (`.ci/run`) installs the Python packages, ccache and z3 that it needs and runs
`make lint test elab`, `make formal` and `make mutants`, with job counts
from `nproc`. It passed in 29 minutes on eight cores, within its aim of about 30, with
12,309 s of processor time, which needs more than its 90 minutes on two cores
(test plan, CI and regression).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-tests, unit testbenches, the CI top-level tests of both builds (`dv/tests/tests.txt`, `dv/tests/tests_sd.txt`) against the Python model, the register header check and the coverage report |
| `make regress` | every top-level test of both builds (163 HD and 50 SD) on the testbenches of `make test`, outside CI |
| `make elab` | Yosys elaboration of both builds, with checks for latches, loops, undriven and multiply driven nets |
| `make test-sd`, `make lint-sd`, `make elab-sd` | the SD parts of `make test`, `make lint` and `make elab` |
| `make formal` | SymbiYosys proofs at small sizes, and the same properties as assertions in Verilator |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests, and the proofs of the equivalent rows |
| `make coverage` | the coverage report alone, over the databases of the last `make test` |
| `make test-dec-full` | the lowest and highest error rates of the HD decoder runs (outside CI) |
| `make longrun` | 50,000 looped-back frames at m = 256, failing on any loss of frame (outside CI) |
| `make conflict-rules` | both conflict rules of the HD decoder model on the same frames (outside CI) |
| `make synth` | ASAP7 synthesis and timing of each unit, with large units and tops by name in `UNITS` and `BUILD_SD=1` for the SD build (outside CI) |
| `make pnr` | ASAP7 layout of each block of the layout list, or one with `make pnr BLOCKS=<block>` (outside CI) |
| `make gls` | reset check of each listed unit netlist from X in Icarus, then one HD and one SD top-level run with those netlists in place of their RTL, synthesizing missing netlists first (outside CI) |

The test plan gives the build time and memory of each testbench.

## Documents

The documents in `doc/` are the interface specification (ports, line format
and registers), the notes on the HD window store and the SD decoder, the
design review, the test plan, the implementation note and the known issues.
