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
`doc/interface.rst`. The HD window and the SD decoder are described in
`doc/hd_window.rst` and `doc/sd_decoder.rst`, the tests in `doc/test_plan.rst`,
the review findings and the tests that reach them in `doc/design_review.rst`,
and the open points in `doc/known_issues.rst`.

## Release 1.0

Release 1.0 contains both builds. The register `BUILD_ID` reads the build
(0 HD, 1 SD), the number of decoder engines (64 HD, 16 SD) and the version 1.0
(interface specification, Registers).

Both builds:

- Client AXI4-Stream ingress with a 512-word elastic FIFO and per-frame payload
  counts `C = min(level, S, C_max)`, spread over the slots by sigma-delta.
- Frame builder with the 128-bit header (alignment word and a field code that
  corrects three errors), 256-bit overhead (payload count, alarms, BIP-8,
  configuration echo, user field), the frame-synchronous x^23 + x^18 + 1
  scrambler, a PRBS31 payload and hitless mode change with eight drain frames.
- Transmit gearbox that packs frames back to back at any bit offset, with
  underrun detection.
- Receive aligner over every bit offset and four carrier rotations, with hunt,
  presync, sync, flywheel and loss of frame.
- Receive deframer (header decode and prediction, chain and drain tracking)
  and egress (descrambler, overhead, payload extraction, elastic FIFO).
- Fixed receive latency per mode, reported in `LATENCY`.
- PRBS31 checker on the receive payload with lock and loss of lock.
- APB register block with shadowed configuration committed at frame
  boundaries, soft resets per direction, interrupts and 64-bit counters read
  through a snapshot, and the C header `sw/msn_fec_regs.h`.

HD build (`msn_fec_hd`, 400 Gb/s on a 1,280-bit line):

- Staircase encoder for every m in 256..512 (step 64) and t in 2..4, one beat
  of up to 2,048 bits per cycle.
- Decoder with 64 closed-form component engines (t up to 4, 10 cycles), the
  per-decode conflict record and a 16-cycle commit bus, the window store with
  flip planes banked by index mod 128 and the output band, the syndrome store
  with its crossing updates, and the scheduler. The window W and the number of
  passes are set per mode within the configuration limit.
- Blocks whose header failed to decode are delivered marked uncorrectable, and
  the receiver recovers the mode when the drain countdown is lost at one m.

SD build (`msn_fec_sd`, 200 Gb/s on a line of 640 three-bit soft samples):

- Product-code encoder.
- Decoder with 16 Chase-Pyndiah engines (16 test patterns, 14-cycle pipeline,
  one line per cycle), three soft block buffers banked on the diagonal, two
  blocks decoded in alternation over six half-iterations, an output buffer,
  overrun handling that passes a block undecoded and marked, and the block
  checks.

## Known issues

The points a user must know are listed below. `doc/known_issues.rst` gives
these with their reasons, and every other open point, waiver and weakness.

- Timing closure is not complete. Every unit, the whole syndrome store
  included, meets 450 MHz before placement, and so does the SD top with every
  path between its units, but the HD top has no timing figure yet, so the
  paths between the HD units are timed only with port budgets.
- Only blocks of the `make pnr` list are laid out, and not all of them have
  been routed with the present SDC. The layout table gives the last step each
  one reached. The large units and the full tops do not fit in the memory of
  the build machine.
- The receive latency is fixed only on a line without gaps inside a header.
- A block that decoded correctly is still marked uncorrectable when its own
  header, or that of the next block of its pair, failed to decode.
- The SD scale factors are tuned on a small number of blocks and are not
  checked against a published curve.
- No top-level test has run on a synthesized netlist. `make gls` checks the
  reset of each unit netlist that fits Icarus.

## Running

The CI run (`.ci/run`) is `make lint test elab`, followed by `make mutants`
and `make formal` side by side, and it installs the Python packages it needs.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
eqy with yices and Bitwuzla, and Python 3.11 with NumPy, galois and pytest.
`make synth` and `make pnr` need the OpenROAD flow with the ASAP7 platform.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-tests (pytest), unit testbenches, top-level tests of both builds against the Python model, the register header check and the coverage report (at least 90% of lines and branches, every cover point hit) |
| `make elab` | Yosys elaboration of both tops (the HD top with its repeated large modules as black boxes, each elaborated once on its own) and the SD units, with checks for latches, loops, undriven and multiply driven nets |
| `make test-sd`, `make lint-sd`, `make elab-sd` | the SD parts of `make test`, `make lint` and `make elab` |
| `make test-dec-full` | the lowest and highest error rates of the HD decoder runs (outside CI) |
| `make longrun` | 50,000 looped-back frames at m = 256, failing on any loss of frame (outside CI) |
| `make conflict-rules` | both conflict rules of the HD decoder model on the same frames (outside CI) |
| `make coverage` | the coverage report alone, over the databases of the last `make test` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests, and the proofs of the equivalent rows |
| `make formal` | SymbiYosys proofs of the syndrome store, the transmit ingress, the egress FIFO, the beat queue, the latency block queue and the beat slice at small sizes, and the same properties as assertions in Verilator |
| `make synth` | ASAP7 synthesis and timing of each unit (outside CI), with large units by name in `UNITS` |
| `make pnr` | ASAP7 layout of the blocks in `BLOCKS` of `syn/Makefile` (outside CI), one with `make pnr BLOCKS=<block>` |
| `make gls` | reset check of every unit netlist of `make synth` from X in Icarus (outside CI), `BUILD_SD=1` for the SD netlists |

The HD top-level testbench builds with 64 engines, and the HD and SD
testbenches verilate their decoder engine once as a hierarchical block. The
test plan gives the build time and memory to expect. A run of `.ci/run` on a
clean clone took 121 minutes on 8 cores, with 6.4 GB in its largest process,
while two syntheses ran beside it (the run before took 96 minutes alone).
The mutant rows now start longest first and the M47 proof is shorter, and the
whole run has not been timed since (known issues).

## Measured results

Each figure names the make target that measured it. The targets are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Transmit client rate, every HD mode, 20 back-to-back frames | 400 Gb/s, no FIFO overflow, no line underrun | 400 Gb/s in all 15 modes, `o_tx_tready` never low, 0 underruns; peak ingress level 66 words (m = 256) to 198 words (m = 512) of 512 | `make test` (`tx_rate_*`) |
| Payload count after a 500-cycle line stall | C <= C_max | every frame within C_max, 0 underruns after the stall | `make test` (`tx_stall`) |
| Lock time from any offset and rotation | 3 frames | 1.03 frames (m = 512), 1.15 frames (m = 256, t = 4), worst over 4 rotations and 12 offsets | `make test` (`rx_lock_*`) |
| Loss of frame | after 5 bad alignment words | on the fifth, not the fourth | `make test` (`rx_case_loss5`) |
| No false loss of frame, `RX_CFG.TOL` = 6, m = 256 | none | 0 losses in 50,000 frames at a BER of 1e-4 and at 2e-2 | `make longrun` |
| Decode drop rate of the conflict rule (DR-11), engine array unit test, 16 engines, seeds 1 to 5 | reported | 0 to 0.03% in pass order, 1.0% to 6.2% in a random slot order that reissues recent slots | `make test` (`tb_msn_hd_engine_array`, which runs seed 1 only) |
| HD engine latency | L_D <= 16 cycles issue to commit | engine 10 cycles | `make test` (`tb_msn_hd_engine`) |
| Receive latency, fixed per mode (W = 7, 64 engines) | <= (W+1) T + 256 cycles | the same for every frame, equal to `LATENCY`, within the limit in every mode (latency table below) | `make test` (`rx_latency`, `rx_latency_256_4`, `rx_rate_*`) |
| HD decoded output against the model, 100 frames per mode at 64 engines, W = 7, two passes | bit for bit, three error rates per mode | middle rate of all 15 modes: bit for bit, words, `o_rx_tuser` and every counter. Lowest and highest rates: bit for bit in all 30 runs, no uncorrectable block at the lowest rates and 16 to 104 uncorrectable blocks at the highest | `make test` (`dec_<m>_<t>_<rate>`), `make test-dec-full` |
| HD rate and latency at 64 engines, all 15 modes, W = 7, two passes | 400 Gb/s, no FIFO overflow, no line stall, fixed latency <= (W+1) T + 256 | 400 Gb/s in every mode, `o_tx_tready` never low, no underrun, words bit for bit with the model, latency per mode in the table below | `make test` (`rx_rate_*`) |
| HD rate and latency at 64 engines, the 12 modes with m = 320 to 512, W = 8, two passes | 400 Gb/s, no FIFO overflow, no line stall, fixed latency <= (W+1) T + 256 | 400 Gb/s in every mode, `o_tx_tready` never low, no underrun, words bit for bit with the model, latency per mode in the table below | `make test` (`rx_rate_w8_*`) |
| Decoder corner cases at 64 engines (DR-1, DR-2 twice, DR-5 with the stored-syndrome checker, miscorrection into the outgoing block) | bit for bit with the model | bit for bit; DR-1 stress (m = 256, W = 5, 3 passes, 6e-3) drops 3,805 of 30,946 decodes | `make test` (`dec_dr*`, `dec_miscorrect`) |
| Receive findings at 64 engines: t rise at one m with corrupted headers, split new-mode header with a long gap, loss declared at a frame, lost countdown at one m with line errors at 1e-3 | as the specification, bit for bit with the model | bit for bit; every new-mode block that leaves before the switch carries `o_rx_tuser`; words, `o_rx_tuser` and counters match the model through both recovery rules with the engines correcting | `make test` (`rx_mode_t_rise`, `rx_mode_split_header`, `rx_case_loss_block`, `rx_mode_lost_noisy`) |
| Configuration limit at 64 engines, every m | the set at the limit runs, one step above is rejected | as required, traffic and active set untouched by the rejected commit | `make test` (`rx_cfg_limit_<m>`) |
| SD client rate, 20 back-to-back frames at 126.7 cycles | 200 Gb/s, no FIFO overflow, no line stall | 199.7 Gb/s taken, `o_tx_tready` never low, 0 underruns, every word delivered once and in order (longest transit 612 cycles); 200.0 Gb/s over 100 frames in the decoding tests and 199.9 Gb/s with frames 124 cycles apart | `make test` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`) |
| SD latency, word holding the first block sample to the first client word | fixed, at most 3 T + 256 = 628 cycles | 426 to 429 cycles, the same for every block with the same first data slot, `LATENCY` read back equal | `make test` (`sd_rate_200g`, `sd_dec_*`, `sd_pace124`, `sd_prbs`) |
| SD decoder latency, frame start at the decoder to first decoded beat | fixed | 416 cycles for every block at frame spacings of 124 and 126.7 cycles, seeds 1 to 3 | `make test` (`tb_msn_sd_decoder`) |
| SD decoded output against the model, 100 frames at Eb/N0 of 5.0, 4.35 and 3.0 dB | bit for bit | bit for bit, words, `o_rx_tuser` and counters; 0, 55 and 107 of 107 output blocks uncorrectable | `make test` (`sd_dec_*`) |
| SD lock time from 8 offsets at 0 and 180 degrees | 3 frames | 1.05 frames at most | `make test` (`sd_lock`) |
| SD overrun, 3 frames at full line rate | counted, blocks passed on undecoded and marked | 3 overruns counted with `IRQ_STATUS.SD_OVERRUN`, the 3 blocks delivered as hard decisions with `o_rx_tuser`, output and counters bit for bit with the model | `make test` (`sd_overrun`) |
| SD overrun, 20 frames at full line rate, then 24 at the 200 Gb/s pace | counted, no block lost | 21 overruns counted, every block delivered 416 cycles after its frame start at the decoder (passed ones as hard decisions with `o_rx_tuser`), output and counters bit for bit with the model on two seeds | `make test` (`sd_overrun_long`, `sd_overrun_long_clean`) |
| Far-end restart into another t with a failed first header | no wrong block leaves unmarked | the last block of the old chain is marked and counted, and every unmarked word equals the word sent | `make test` (`rx_mode_restart_hdr_err`, `rx_mode_restart_hdr_dec`) |
| Receive sets outside the limit committed before sync | rejected with status and interrupt | nine sets rejected on an idle line, in hunt and in presync, the active set kept, the next legal set applied, then decoded output bit for bit with the model | `make test` (`rx_cfg_early`) |
| SD loss and relock with blocks in the decoder | loss on the fifth bad word, earlier blocks delivered | loss 630 cycles after a 3-sample slip, relock, `CNT_LOF` = 1, output, BIP-8 errors and counters bit for bit with the model | `make test` (`sd_loss`) |
| SD resets in mid-traffic (power-on, TX soft, RX soft, RX soft after an uncorrectable burst) | an APB access and a client word in the first cycle after each | an APB setup phase and a client handshake in the first cycle after each reset; after `i_rst_n` relock and every later word in order; after `RX_SRST` output and counters bit for bit with the model, also with two uncorrectable blocks of the burst in the decoder at the reset; after `TX_SRST` one loss of frame, relock and the words from the relock on in order | `make test` (`sd_rst_por`, `sd_tx_srst`, `sd_srst`, `sd_burst_srst`) |
| SD PRBS31 end to end, 20 frames at 5.0 dB | no error | 1,650 PRBS31 words, the checker locked, 0 errors and no loss of lock, output and counters bit for bit with the model | `make test` (`sd_prbs`) |
| HD window band fill, worst legal configuration per m at 64 engines | each band complete before its first beat | slack 0 in band 0 for every m, the derived bound, at every start phase | `make test` (`tb_msn_hd_window`, also run at 16 engines) |
| Clock | 450 MHz on ASAP7 | every synthesized unit meets it before placement, the whole syndrome store by 537 ps after repair; the full tops have no timing figure | `make synth` |
| RTL coverage of the test run, 192 runs merged | 90% of lines and of branches, every cover point of the test plan | lines 2,598 of 2,603 (99.8%), branches 1,129 of 1,137 (99.3%), 52 of 52 cover points hit, from the databases of a clean-clone `.ci/run` with the report run again after the commit unit's table functions were excluded | `make test` |

### HD latency per mode

Measured by `make test` (`rx_rate_*` and `rx_rate_w8_*`) at 64 engines and two
passes, from the line word holding frame bit 128 to the first client word, on
every frame of 24. The value is the same for every frame with the same first
data slot and differs by one cycle between slots, so a range is given.
`LATENCY` reads back the measured value. W = 8 with two passes is legal from
m = 320 on.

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

`make synth` synthesizes each unit on its own with the Yosys step of the
OpenROAD flow (`read_slang`, `syn/config.mk`) and times the netlist with
OpenSTA at the ASAP7 slow corner (RVT, SS) against a 2,220 ps clock (450 MHz).
Clocks are ideal, and inputs and outputs each take 30% of the period
(`syn/constraint.sdc`). The input budget is applied as one path delay limit
from all data inputs, which gives each input path the slack of an input delay,
because OpenSTA does not finish a unit with tens of thousands of input delays.
RAM wrappers map every array behind them to `fakeregfile_128x64` macros
(`MSN_ASAP7_MACROS`), whatever its size. Units take their product
parameters (E = 64 in the HD build). Each unit leaves `timing.rpt` in
`build/syn/<unit>/`, and `build/syn/summary.txt` has one line per unit. Cells
are standard cells, and the cells and flops of a unit include its black boxes.
Nothing is placed, so wire loads are not in these figures. The default list
takes over an hour, half of it in the encoder.

### HD units in the default list

Measured by `make synth`. Every unit meets 450 MHz before placement. The engine and scheduler rows
were measured on this release's RTL before the others. The register block, performance monitor,
ingress, frame builder, encoder, gearbox, aligner and deframer rows come from the last `make synth
UNITS=msn_fec_hd`, and the egress row from `make synth UNITS=msn_rx_egress` with its user flag
reset.

| Unit | Cells | Flops | Macros | Worst slack (ps) | Worst path | Levels | Worst register-to-register slack (ps) |
|---|---:|---:|---:|---:|---|---:|---:|
| `msn_regs` | 3,470 | 198 | 0 | 486 | `i_paddr` to `o_prdata` | 10 | 1,667 |
| `msn_perf_mon` | 10,245 | 2,321 | 0 | 1,455 | `o_snapshot` register to port | 0 | 1,514 |
| `msn_tx_ingress` | 104,523 | 11,312 | 64 | 377 | `wr_ptr_r` to bank read enable | 11 | 377 |
| `msn_frame_builder` | 192,144 | 23,931 | 0 | 676 | `i_srst` to `o_frame_start` | 5 | 1,119 |
| `msn_hd_encoder` | 815,789 | 63,151 | 0 | 848 | `i_srst` to `o_beat_ready` | 2 | 1,445 |
| `msn_tx_gearbox` | 93,175 | 14,567 | 0 | 824 | `i_srst` to `o_beat_ready` | 2 | 1,685 |
| `msn_rx_aligner` | 123,592 | 10,894 | 0 | 959 | `i_len_update` to `u_ctrl/target_r` | 13 | 1,383 |
| `msn_rx_deframer` | 130,118 | 15,159 | 0 | 854 | `u_hdr_decoder/s3_sigma3_r` to `u_hdr_decoder/o_ok` | 25 | 854 |
| `msn_rx_egress` | 143,526 | 12,227 | 34 | 633 | `u_fifo/read_ptr_r` to `u_fifo/read_ptr_r` | 9 | 633 |
| `msn_hd_engine` | 25,591 | 1,118 | 0 | 560 | `i_synd` to `u_locator/sigma2_r` | 22 | 789 |
| `msn_hd_scheduler` | 6,470 | 865 | 0 | 246 | `i_beat` to `o_cfg_take` | 16 | 850 |

- The encoder and the frame builder end in two-entry ready slices
  (`msn_beat_skid`), so no ready path runs from the gearbox back to the
  builder or the ingress. The frame builder still passes `i_head_valid` to
  `o_pop` into the ingress queue, which the SD top times end to end (Top
  level).

### Large HD units

The large units run by name, for example `make synth UNITS=msn_hd_window`
(`HD_UNITS` names the engine array, the syndrome store and the window). A unit
that is too large for one Yosys run is built from its submodules as black boxes
(`BLACKBOXES_<unit>` in `syn/Makefile`), each synthesized once and linked into
the parent for timing. A black box with many instances is linked as the timing
model of its own netlist (model). The syndrome store group and shell are cut
into slices before ABC maps them (`syn/synth_partition.tcl`). The plane, the
band and the whole window are timed after OpenROAD `repair_design
-pre_placement` has buffered the nets into their bank and row models, and their
rows give the figures after repair. These runs take from minutes to about an
hour each and up to 6 GB.

| Unit | Black boxes | Cells | Flops | Macros | Worst slack (ps) | Worst path | Make target |
|---|---|---:|---:|---:|---:|---|---|
| `msn_hd_conflict_record` | none | 83,818 | 0 | 0 | 894 | `i_valid` to `o_record`, 30 levels | `make synth UNITS=msn_hd_conflict_record` |
| `msn_hd_engine_array` | `msn_hd_engine` (model), `msn_hd_conflict_record` | 3,130,746 | 133,511 | 0 | 84 | `i_flush` to `slot_record` of record 1, 34 levels (register to register 682) | `make synth UNITS=msn_hd_engine_array` |
| `msn_hd_synd_group` | none | 667,427 | 23,616 | 0 | 582 | `i_cross_column_enable` to a slot register, 21 levels, after repair with input buffers (register to register 1,896) | `make synth UNITS=msn_hd_syndrome_store` |
| `msn_hd_window_bank` | none | 607 | 104 | 1 | 1,186 | `i_commit_rd` to `valid_r`, 11 levels (register to register 1,853) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_window_plane` | `msn_hd_window_bank` (model) | 631,057 | 106,508 | 1,024 | 1,185 | `i_clear_slot` to a bank clear input, 6 levels (register to register 1,721) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_window_band_row` | none | 20,153 | 1,024 | 0 | 1,139 | `i_land_band` to a band register, 10 levels (register to register 1,942) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_window_band` | `msn_hd_window_band_row` (model) | 1,290,293 | 65,594 | 0 | 675 | `i_release` to `o_col_fill_en`, 5 levels (register to register 1,573) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_window_out` | none | 290,540 | 13,023 | 0 | 885 | `row_r` to `o_release`, 13 levels (register to register 1,049) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_window` | `msn_hd_window_plane`, `msn_hd_window_band`, `msn_hd_window_out` | 3,352,282 | 306,544 | 2,368 | 853 | `u_out/row_r` to the fill read enable of a column plane bank, 30 levels (register to register) | `make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"` |
| `msn_hd_synd_commit` | none | 544,692 | 5,866 | 0 | 711 | `o_valid` register to `o_row_hits`, 11 levels (register to register 1,917) | `make synth UNITS=msn_hd_synd_commit` |
| `msn_hd_syndrome_store` | `msn_hd_synd_group` (model), `msn_hd_synd_commit` (model) | 6,675,221 | 200,174 | 0 | 537 | after repair, a commit unit hit port to a group input; 47 before repair, where one check mask register of a check slice drove 1,140 pins through one buffer | `make synth UNITS=msn_hd_syndrome_store` |

- The conflict record is combinational and has no port budget, so its slack
  is the period less its delay. Its figure comes from the timing step of its
  target, run again on its netlist. The engine array times it again from register
  to register.
- The engine array meets the period by 84 ps on the flush input with its port
  budget through a conflict record. The top level must check that budget.
- The buffer trees that the repair inserts (9,447 buffers in a plane and
  161,097 in the whole window) will change once the banks are placed.

### SD units

Measured by `make synth UNITS="msn_sd_engine msn_sd_decoder msn_sd_encoder"`
(`SD_UNITS`). The engine is built from its five stages as black boxes, with its
16 algebra units linked as a timing model, and the decoder takes its 16 engines
as the engine model. The rows of the buffers, the output unit and the decoder
come from `make synth UNITS="msn_sd_dec_output msn_sd_dec_buffers
msn_sd_decoder"`. These three units are also timed after OpenROAD `repair_design` (`repaired.rpt`), which inserts no buffer
in any of them. In the last run it resized 6 cells of the decoder, whose
worst slack after repair is 498 ps on the same path (6,235,145 cells). The
other figures after repair equal those below. Every SD unit meets 450 MHz before placement.

| Unit | Black boxes | Cells | Flops | Macros | Worst slack (ps) | Worst path | Levels | Register to register (ps) |
|---|---|---:|---:|---:|---:|---|---:|---:|
| `msn_sd_eng_select` | none | 33,810 | 2,580 | 0 | 858 | `i_mag` to `level1_r` | 20 | 1,166 |
| `msn_sd_eng_syndrome` | none | 6,228 | 417 | 0 | 962 | `i_lrp` to `o_synd1` register | 13 | 1,918 |
| `msn_sd_eng_algebra` | none | 1,715 | 45 | 0 | 372 | `i_synd1` to `inv_cube_r` | 25 | 1,138 |
| `msn_sd_eng_metric` | none | 42,552 | 861 | 0 | 810 | `i_lrp` to `term_undo_r` | 17 | 1,367 |
| `msn_sd_eng_extrinsic` | none | 172,316 | 8,576 | 0 | 794 | `i_lrp` to `mask_r` | 16 | 1,385 |
| `msn_sd_engine` | the five stages, `msn_sd_eng_algebra` (model) | 340,151 | 31,343 | 0 | 667 | `i_half` to `soft_r` | 18 | 938 |
| `msn_sd_dec_buffers` | none | 644,953 | 39,822 | 512 | 1,259 | `i_write_ext` to macro write data | 6 | 1,468 |
| `msn_sd_dec_output` | none | 139,975 | 11,739 | 128 | 844 | `i_decision` to `u_check.row_bad_r` | 14 | 1,156 |
| `msn_sd_decoder` | `msn_sd_engine` (model), `msn_sd_dec_buffers`, `msn_sd_dec_output` | 6,228,951 | 553,534 | 640 | 567 | `i_srst` to `o_lof_frame` | 9 | 1,143 |
| `msn_sd_encoder` | none | 104,618 | 17,031 | 0 | 847 | `i_srst` to `o_beat_ready` | 2 | 1,624 |

- Every macro control pin of the buffers and the output unit is driven by one
  flop of `msn_sd_ram_group`, or by one AND2 that holds the macros idle in
  reset, with at most 16 macro loads. The copies carry `(* keep *)` so that
  Yosys does not merge them.
- The SD encoder and decoder rows were measured again by `make synth
  BUILD_SD=1 UNITS=msn_fec_sd`, the encoder with its output ready slice.

### Top level

Each top is timed from its own netlist, with every unit linked as the timing
model of its own netlist, so that every path between units sees its real
driver and load. The models of the small units come from OpenSTA
`write_timing_model` and keep the paths that pass through a unit. The
decoders and their large units are modelled from the slack of each port, with
a combinational arc for every input that reaches an output (`syn/port_model.tcl`).
The top's own ports keep the 30% budget. Hold arcs are written only in the
models of the small units, so hold between units is left to layout.

| Top | Cells | Flops | Macros | Worst slack (ps) | Worst path | Worst path between units (ps) | Make target |
|---|---:|---:|---:|---:|---|---|---|
| `msn_fec_sd` | 7,153,101 | 679,684 | 738 | 516 | `i_paddr` through `msn_regs` to `o_prdata` | 978, frame builder register through `o_pop` into the ingress queue | `make synth BUILD_SD=1 UNITS=msn_fec_sd` |
| `msn_fec_hd` | not reached | | | | | | `make synth UNITS=msn_fec_hd` |

The paths between SD units that the design review names all meet:

| Path | Slack (ps) |
|---|---:|
| Frame builder `o_pop` into the ingress queue (worst through `o_pop`, from a builder register; the ingress head register through `i_head_valid` is shorter) | 978 |
| Register block `o_rx_srst` into the decoder's reset flops | 1,378 |
| Encoder `o_beat_ready` slice register into the frame builder | 1,585 |
| Deframer `o_beat_valid` through the decoder to `o_lof_frame` and the performance monitor | 1,600 |
| Aligner `o_frame_start` through the decoder to `o_overrun` and the register block | 1,941 |

The HD top needs the window, the scheduler and the decoder model first, and
its run has not finished.

## Layout

`make pnr` lays out each block in `BLOCKS` of `syn/Makefile` on its own with
the OpenROAD flow, from one config and SDC, and `syn/pnr_report.tcl` times the
routed design from `6_final.odb` and its parasitics at the slow (WC) and fast
(BC) corners. Every port has a maximum and a minimum delay. The minimum input
delay includes 100 ps of clock latency for the launching register in the
parent. A block that stops after placement is timed from its placed database
with estimated parasitics and ideal clocks, and still fails. Detailed routing
runs on `PNR_CORES` threads (2 by default), because its memory grows with the
thread count (the HD engine peaked at 7.9 GB on eight threads, and the SD
select stage at 10.2 GB on four).

| Block | Cells | Core use | Last step | Setup slack WC, BC (ps) | Hold slack WC, BC (ps) | Router DRC violations | Make target |
|---|---:|---:|---|---:|---:|---:|---|
| `msn_regs` | 4,611 | 30% | routed | 135, 491 | 34, 48 | 0 | `make pnr BLOCKS=msn_regs` |
| `msn_perf_mon` | 11,431 | 50% | routed | 961, 1,255 | 23, 44 | 0 | `make pnr BLOCKS=msn_perf_mon` |
| `msn_hd_scheduler` | 6,174 | 50% | routed | 64, 517 | 16, 37 | 0 | `make pnr BLOCKS=msn_hd_scheduler` |
| `msn_sd_eng_algebra` | 1,654 | 50% | routed | 237, 936 | 33, 56 | 0 | `make pnr BLOCKS=msn_sd_eng_algebra` |
| `msn_sd_eng_syndrome` | 6,794 | 50% | global routing | 795 (WC, global routing) | 6 (WC, global routing) | not routed | `make pnr BLOCKS=msn_sd_eng_syndrome` |
| `msn_hd_engine` | 25,388 | 50% | global routing | 304 (WC, global routing) | 26 (BC, global routing) | not routed | `make pnr BLOCKS=msn_hd_engine` |
| `msn_hd_window_bank` (one macro) | 783 | 20% | routed | 1,131, 1,372 | 24, 25 | 0 | `make pnr BLOCKS=msn_hd_window_bank` |
| `msn_hd_window_band_row` | 21,774 | 30% | routed | 729, 1,152 | 78, 76 | 0 | `make pnr BLOCKS=msn_hd_window_band_row` |
| `msn_sd_eng_select` | 35,460 | 50% | routed | 869, 1,260 | 51, 50 | 0 | `make pnr BLOCKS=msn_sd_eng_select` |
| `msn_sd_eng_metric` | 42,567 | 50% | placed | 395 (estimated, WC) | not timed | not routed | `make pnr BLOCKS=msn_sd_eng_metric` |
| `msn_hd_synd_group_e1` (one index unit) | 7,627 | 30% | global routing | 909 (WC, global routing) | 70 (WC, global routing) | not routed | `make pnr BLOCKS=msn_hd_synd_group_e1` |
| `msn_hd_conflict_record` | 83,818 (synthesis) | 50% | synthesis | not timed | not timed | not routed | `make pnr BLOCKS=msn_hd_conflict_record` |

Every row comes from the present config and SDC. The window bank, band row
and SD select stage were routed, and the SD metric stage placed, in an
earlier `make pnr` run. The other rows come from the last runs, which ran
on two threads with at most 6 GB for all layout runs together. A row that stops at global routing gives the flow's own report after
that step (global routing parasitics, propagated clocks, corner of the worst
path in brackets) in place of the routed figures. The HD engine, routed
earlier with a minimum input delay of 20 ps, had 277 and 989 ps of setup slack
and 55 and 27 ps of hold slack with no router violation. With the present SDC
it was stopped in detailed routing to keep within the memory share. So was
the SD syndrome stage, which had 801 and 1,207 ps of setup slack and 19 and
14 ps of hold slack in its earlier routed run (known issues, Synthesis and
layout).

`msn_regs` needs the longer die edge of a 30% core use for its 1,353 ports,
the band row its 3,100 ports, the store index unit its 1,933 ports, and the
window bank the height of its macro. Hold repair added 3,016 buffers to the
SD select stage, on the inputs of its first sort level.

The syndrome store group has no module for one index unit, because the store
is cut into the cones of its index units only inside synthesis. The group is
therefore laid out as `msn_hd_synd_group_e1`, the group with E = 1 and the
product GF(2^10), four syndromes, nine slots and eight beat rows. That is
exactly one index unit with its slot registers, ingest chain and crossing
terms, and the smallest override that keeps the flow stock. Its crossing
parity trees take one engine instead of 64, so the cone into the slot
registers is shallower than in the product group. The conflict record is
placed globally only (`PNR_STOP_msn_hd_conflict_record`), because routing
83,818 cells does not fit the memory of the machine. The SD engine and every
larger unit do not fit a layout on this machine (known issues, Synthesis and
layout).

## Gate-level reset check

`make gls` simulates each unit netlist that `make synth` left in its work
folder (`build/syn`, or `build/syn_sd` with `BUILD_SD=1`) in Icarus, with the
ASAP7 cell models, the netlists of its black boxes linked, and a model of
`fakeregfile_128x64` at the pins of its Liberty view (`dv/tb/gls/`). Every
flop and macro word starts X. The inputs are held at 0 and the ready inputs at
1, the clock runs, and `i_rst_n` is low for one cycle, because the
specification gives no minimum reset length. Every control output must then be
0 or 1 in each of the 16 cycles after the release. Control outputs are all
outputs except the payload and the fields that a valid qualifies, which
`dv/tb/gls/run_gls.py` lists per unit. The line of a unit also names the data
outputs that were still X. A unit of `GLS_UNITS` without a netlist, a netlist
that does not compile or simulate, and a unit over `GLS_MAX_CELLS` fail the
target.

Icarus needs about 10.5 kB per cell to compile a netlist, more than it needs
to run it, and the SD deframer (263,811 cells) peaked at 2.76 GB. Units above
270,000 cells, black boxes included, do not fit in 3 GB and are not run. Each
top is several million cells, so no top-level test has run on a synthesized
netlist.

Cells are standard cells and macros, black boxes included. Time is compile and
simulation, on a machine shared with two syntheses.

| Unit | Build | Cells | Result | Time (s) | Peak memory (MB) | Make target |
|---|---|---:|---|---:|---:|---|
| `msn_regs` | HD | 3,470 | pass | 1 | 53 | `make gls` |
| `msn_perf_mon` | HD | 10,245 | pass | 4 | 121 | `make gls` |
| `msn_tx_ingress` | HD | 104,587 | pass | 48 | 1,056 | `make gls` |
| `msn_frame_builder` | HD | 192,144 | pass | 107 | 1,967 | `make gls` |
| `msn_hd_encoder` | HD | 802,896 | not run, no netlist yet and too large | | | `make gls` |
| `msn_tx_gearbox` | HD | 93,175 | pass | 24 | 1,007 | `make gls` |
| `msn_rx_aligner` | HD | 123,592 | pass | 36 | 1,218 | `make gls` |
| `msn_rx_deframer` | HD | 130,118 | pass | 50 | 1,389 | `make gls` |
| `msn_rx_egress` | HD | 143,560 | pass | 49 | 1,463 | `make gls` |
| `msn_rx_latency` | HD | 1,128 | pass | 1 | 31 | `make gls` |
| `msn_prbs_checker` | HD | 11,839 | pass | 4 | 159 | `make gls` |
| `msn_hd_scheduler` | HD | 6,470 | pass | 2 | 84 | `make gls` |
| `msn_hd_engine` | HD | 25,591 | pass | 10 | 274 | `make gls` |
| `msn_hd_conflict_record` | HD | 83,818 | pass, no control output | 40 | 856 | `make gls` |
| `msn_hd_engine_array` | HD | 3,130,746 | not run, too large | | | `make gls` |
| `msn_hd_synd_group` | HD | 619,238 | not run, too large | | | `make gls` |
| `msn_hd_synd_commit` | HD | 544,692 | not run, too large | | | `make gls` |
| `msn_hd_syndrome_store` | HD | 6,245,466 | not run, too large | | | `make gls` |
| `msn_hd_window_bank` | HD | 608 | pass, no control output | 1 | 27 | `make gls` |
| `msn_hd_window_band_row` | HD | 20,153 | pass, no control output | 6 | 213 | `make gls` |
| `msn_hd_window_plane` | HD | 622,634 | not run, too large | | | `make gls` |
| `msn_hd_window_band` | HD | 1,290,115 | not run, too large | | | `make gls` |
| `msn_regs` | SD | 3,096 | pass | 1 | 51 | `make gls BUILD_SD=1` |
| `msn_perf_mon` | SD | 10,245 | pass | 3 | 121 | `make gls BUILD_SD=1` |
| `msn_tx_ingress` | SD | 104,587 | pass | 40 | 1,056 | `make gls BUILD_SD=1` |
| `msn_frame_builder` | SD | 192,145 | pass | 86 | 1,968 | `make gls BUILD_SD=1` |
| `msn_sd_encoder` | SD | 104,618 | pass | 39 | 1,141 | `make gls BUILD_SD=1` |
| `msn_tx_gearbox` | SD | 71,234 | pass | 18 | 767 | `make gls BUILD_SD=1` |
| `msn_rx_aligner` | SD | 40,171 | pass | 13 | 444 | `make gls BUILD_SD=1` |
| `msn_rx_deframer` | SD | 263,811 | pass | 129 | 2,763 | `make gls BUILD_SD=1` |
| `msn_sd_eng_select` | SD | 33,810 | pass, no control output | 9 | 375 | `make gls BUILD_SD=1` |
| `msn_sd_eng_syndrome` | SD | 6,228 | pass, no control output | 2 | 87 | `make gls BUILD_SD=1` |
| `msn_sd_eng_algebra` | SD | 1,715 | pass, no control output | 1 | 37 | `make gls BUILD_SD=1` |
| `msn_sd_eng_metric` | SD | 42,552 | pass, no control output | 17 | 466 | `make gls BUILD_SD=1` |
| `msn_sd_eng_extrinsic` | SD | 172,316 | pass, no control output | 70 | 1,727 | `make gls BUILD_SD=1` |
| `msn_sd_engine` | SD | 340,151 | not run, too large | | | `make gls BUILD_SD=1` |
| `msn_sd_dec_buffers` | SD | 645,465 | not run, too large | | | `make gls BUILD_SD=1` |
| `msn_sd_dec_output` | SD | 140,103 | pass | 64 | 1,545 | `make gls BUILD_SD=1` |
| `msn_rx_egress` | SD | 115,088 | pass | 41 | 1,180 | `make gls BUILD_SD=1` |
| `msn_rx_latency` | SD | 1,143 | pass | 1 | 31 | `make gls BUILD_SD=1` |
| `msn_prbs_checker` | SD | 11,839 | pass | 4 | 159 | `make gls BUILD_SD=1` |
| `msn_sd_decoder` | SD | 6,229,591 | not run, too large | | | `make gls BUILD_SD=1` |

- `o_rx_tuser` is a control output. The egress FIFO resets it, so that it is
  known before the first client word. The egress rows were run again on
  netlists with that reset (`make synth UNITS=msn_rx_egress`, and with
  `BUILD_SD=1`).
- The window output unit (290,540 cells), the whole window, the HD decoder and
  both tops had no netlist in these runs, and each is larger than the limit.
  The HD encoder row gives its cell count from `make synth`.
- The netlists of each run came from `make synth` of this RTL, in the work
  folders of two synthesis runs and of a run of the smaller units alone.
