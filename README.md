# Messina-FEC

Messina-FEC is a line-side forward error correction and framing block for a
400 Gb/s coherent DSP, written in SystemVerilog for one clock near 450 MHz on
ASAP7. The HD build (`msn_fec_hd`) carries a hard-decision staircase code
with overhead from 4.3% to 19.1% on a 1,280-bit line. The SD build
(`msn_fec_sd`, a product code with Chase-Pyndiah decoding at 200 Gb/s) shares
the framer and client side. Its encoder and decoder engine are built with
their own testbenches, and its top level is not built yet.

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
  record and the 16-cycle commit bus, the window store with flip planes
  banked by index mod 128 and the output band (`doc/hd_window.rst`), the
  syndrome store with its crossing updates, and the scheduler (slot order,
  pair existence, period flywheel at loss, output at a fixed offset from the
  block's own frame start, W applied with an empty window). The decoded
  output, `o_rx_tuser` and the counters match the slot-level reference model
  bit for bit in the decoder tests.
- Fixed receive latency per mode, reported in `LATENCY`.
- Receive mode recovery when the drain countdown is lost at one m.
- PRBS31 checker on the receive payload with lock and loss of lock, and a
  test that compiles `sw/msn_fec_regs.h` and compares it with the RTL's
  register map and the specification.
- SD build units: the product-code encoder and the Chase-Pyndiah engine
  (16 test patterns, 14-cycle pipeline, one line per cycle), both bit-exact
  against the reference model (`doc/sd_decoder.rst`), and a bit-exact
  decoder model with a soft AWGN channel.

Not built yet: the SD block buffers, schedule and top level. `doc/known_issues.rst`
lists these and the open weaknesses.

## Running

The test command is `make lint test elab`, followed by `make mutants`
(`.ci/run` runs both and installs the Python packages it needs). Tools:
Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with NumPy,
galois and pytest.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the HD build and the SD units |
| `make test` | model self-tests (pytest), unit testbenches, top-level tests with the Python checkers, the register header check |
| `make elab` | Yosys elaboration of the HD top (16 engines) and the SD units, with checks for latches, loops, undriven and multiply driven nets |
| `make test64` | the decoder tests that need 64 engines (outside CI) |
| `make longrun` | 50,000 looped-back frames at m = 256 with the default tolerance, failing on any loss of frame (outside CI) |
| `make mutants` | the planted-fault table `dv/mutants/mutants.tsv` against its tests |
| `make synth`, `make pnr` | ASAP7 synthesis and layout in the OpenROAD flow (outside CI) |

Top-level tests build with `ENGINES=16`. The product has 64 engines.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transmit client rate, every HD mode, 20 back-to-back frames | 400 Gb/s, no FIFO overflow, no line underrun | 400 Gb/s in all 15 modes, `o_tx_tready` never low, 0 underruns; peak ingress level 62 words (m = 256) to 195 words (m = 512) of 512 | `make test` (`tx_rate_*`) |
| Payload count after a 500-cycle line stall | C <= C_max | every frame within C_max, 0 underruns after the stall | `make test` (`tx_stall`) |
| Lock time from any offset and rotation | 3 frames | 1.03 frames (m = 512), 1.15 frames (m = 256, t = 4), worst over 4 rotations and 12 offsets | `make test` (`rx_lock_*`) |
| Loss of frame | after 5 bad alignment words | on the fifth, not the fourth | `make test` (`rx_case_loss5`) |
| No false loss of frame, `RX_CFG.TOL` = 6, m = 256 | none | 0 losses in 50,000 frames at a BER of 1e-4 and at 2e-2 | `make longrun` |
| Decode drop rate of the conflict rule (DR-11), engine array unit test | reported | 0 of 7,116 decodes with positions in pass order, 27% in a random slot order that reissues recent slots | `make test` (`tb_msn_hd_engine_array`) |
| HD engine latency | L_D <= 16 cycles issue to commit | engine 10 cycles | `make test` (`tb_msn_hd_engine`) |
| Receive latency, fixed per mode (W = 7, 16 engines) | <= (W+1) T + 256 cycles | 1,501 cycles at m = 512, t = 2 (limit 1,895) and 422 cycles at m = 256, t = 4 (limit 666), the same for every frame, equal to `LATENCY`; other modes not measured | `make test` (`rx_latency`, `rx_latency_256_4`) |
| HD decoded output against the model, 100 frames at three error rates | bit for bit | bit for bit, words, `o_rx_tuser` and counters, for m = 256/t = 4, 384/3 and 512/2 at 16 engines (cut periods below m = 512), uncorrectable blocks at the highest rate of each; 64-engine tests not run | `make test` (`dec_*`) |
| Decode drop rate at the top level (DR-11), 16 engines | reported | 0 in most runs, 1 of 23,422 at m = 256 and 6e-3, 132 of 38,784 at m = 256 and 1e-2 | `make test` (`dec_*`) |
| SD throughput | 200 Gb/s | not measured: the SD top level is not built | |
| Clock | 450 MHz on ASAP7 | met before placement by every unit in the Synthesis table (worst slack 377 ps); the engine array, window, syndrome store and full top not synthesized | `make synth` |

## Synthesis

`make synth` synthesizes each unit on its own with the Yosys step of the OpenROAD
flow (`read_slang`, `syn/config.mk`) and times the netlist with OpenSTA at the ASAP7
slow corner (RVT, SS) against a 2,220 ps clock. Clocks are ideal, and inputs and
outputs each take 30% of the period (`syn/constraint.sdc`). The reset input is left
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
| `msn_hd_engine` | 25,466 | 1,078 | 0 | 560 | `i_synd` to `u_locator/sigma2_r` | 22 | 777 |
| `msn_hd_scheduler` | 6,488 | 862 | 0 | 385 | `i_beat` to `o_ingest_clear` | 13 | 978 |

Cells are standard cells. Every unit above meets 450 MHz before placement. Some
figures deserve a note:

- The encoder stall enable (`i_coded_ready`) reaches all 59,017 flops through a
  buffer tree of about ten levels and arrives with 839 ps of slack. Wire delay
  after placement will take part of that margin.
- The tightest internal paths are the FIFO read enables into the macros
  (`msn_tx_ingress`, `msn_rx_egress`), the header decoder result in the deframer
  (`u_hdr_decoder/o_ok`, 867 ps) and the root-to-position stage of the engine
  (777 ps).
- Some handshakes pass through units combinationally. The encoder passes
  `i_coded_ready` to `o_beat_ready`, and the frame builder passes `i_head_valid`
  to `o_pop`, which goes on into the ingress queue. Added up from the unit
  reports, the longer of these chains takes about 1.1 ns, well inside the period,
  but only a top-level run checks it.

The engine array, syndrome store, window and the full HD top are not in the table.
At E = 64 the engine array was still in elaboration after 20 minutes, the window
passed 8 GB in technology mapping, and the syndrome store and the top are larger,
so `UNITS` leaves them out. They run when named in `UNITS`.

## Notes

- `make pnr` lays out the blocks listed in `syn/Makefile` one at a time from
  one config and SDC, because the full HD build is several million cells.
  It has not been run on this design yet. `make synth` has been run on the
  units in its table.
