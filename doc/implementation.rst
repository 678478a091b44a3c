Implementation
==============

Each top is several million cells, so we synthesize, time, lay out and
reset-check the design one unit at a time. Every step uses the stock OpenROAD
flow with the ASAP7 platform, from one config (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). None of these targets runs in CI.

Synthesis
---------

``make synth`` synthesizes each unit on its own with the Yosys step of the
flow (``read_slang``) and times the netlist with OpenSTA at the ASAP7 slow
corner (RVT, SS) against a 2,220 ps clock (450 MHz). Clocks are ideal, and
inputs and outputs each take 30% of the period. Nothing is placed and the
ASAP7 libraries have no wire load model, so only pin loads count.

The block reset is timed like any other input. Each unit takes ``i_rst_n``
from a register of its own in the top, which the 30% input budget stands for.
``make synth`` fails a unit whose worst or register-to-register slack is
negative or missing in its final report, which for a repaired unit is the one
after repair, and black boxes are checked in the same way.

The input budget is applied as one path delay limit from all data inputs
instead of an input delay on each port, because OpenSTA does not finish a
unit with tens of thousands of input delays. Each input path still gets the
slack of an input delay, and the path reports show a ``max_delay`` of
1,554 ps in place of an input external delay. Hold paths from inputs take a
matching minimum delay limit but are not reported.

RAM wrappers map every array behind them to ``fakeregfile_128x64`` macros
(``MSN_ASAP7_MACROS``), whatever its size. Units take their product parameters
(E = 64 in the HD build). Each unit leaves ``timing.rpt`` in
``build/syn/<unit>/``, and ``build/syn/summary.txt`` has one line per unit.
Cells are standard cells, and the cells and flops of a unit include its black
boxes. The default list takes over an hour, half of it in the encoder.

HD units
~~~~~~~~

Every unit below meets 450 MHz before placement with the block reset timed.
The rows come from runs of the default list and of ``msn_rx_latency
msn_prbs_checker``. The synthesis for the netlist test on the present RTL
gave every row again except the encoder's, which it does not build.

=====================  =======  ======  ======  ================  =======================================================  ======  =========================  ======================================================
Unit                   Cells    Flops   Macros  Worst slack (ps)  Worst path                                               Levels  Register to register (ps)  Make target
=====================  =======  ======  ======  ================  =======================================================  ======  =========================  ======================================================
``msn_regs``           3,470    198     0       486               ``i_paddr`` to ``o_prdata``                              10      1,667                      ``make synth``
``msn_perf_mon``       10,245   2,321   0       1,313             ``i_rst_n`` to ``low_r``                                 5       1,514                      ``make synth``
``msn_tx_ingress``     104,523  11,312  64      377               ``wr_ptr_r`` to bank read enable                         11      377                        ``make synth``
``msn_frame_builder``  192,144  23,931  0       676               ``i_srst`` to ``o_frame_start``                          5       1,119                      ``make synth``
``msn_hd_encoder``     815,789  63,151  0       848               ``i_srst`` to ``o_beat_ready``                           2       1,445                      ``make synth``
``msn_tx_gearbox``     93,175   14,567  0       824               ``i_srst`` to ``o_beat_ready``                           2       1,685                      ``make synth``
``msn_rx_aligner``     123,592  10,894  0       959               ``i_len_update`` to ``u_ctrl/target_r``                  13      1,383                      ``make synth``
``msn_rx_deframer``    130,118  15,159  0       854               ``u_hdr_decoder/s3_sigma3_r`` to ``u_hdr_decoder/o_ok``  25      854                        ``make synth``
``msn_rx_egress``      143,526  12,227  34      633               ``u_fifo/read_ptr_r`` to ``u_fifo/read_ptr_r``           9       633                        ``make synth``
``msn_hd_engine``      25,591   1,118   0       560               ``i_synd`` to ``u_locator/sigma2_r``                     22      789                        ``make synth``
``msn_hd_scheduler``   6,492    871     0       319               ``i_beat`` to ``o_ingest_clear``                         13      900                        ``make synth``
``msn_rx_latency``     1,128    214     0       1,112             ``i_block_count`` to ``announced_r``                     10      1,556                      ``make synth UNITS="msn_rx_latency msn_prbs_checker"``
``msn_prbs_checker``   11,839   2,490   0       1,407             ``i_rst_n`` to ``run_r``                                 4       1,407                      the same
=====================  =======  ======  ======  ================  =======================================================  ======  =========================  ======================================================

The encoder and the frame builder end in two-entry ready slices
(``msn_beat_skid``), so no ready path runs from the gearbox back to the
builder or the ingress. The frame builder still passes ``i_head_valid`` to
``o_pop`` into the ingress queue, and the SD top times that path end to end
(Top level).

Large HD units
~~~~~~~~~~~~~~

The engine array, the syndrome store and the window run only when named
(``HD_UNITS``), for example ``make synth UNITS=msn_hd_window``. A unit too
large for one Yosys run is built from its submodules as black boxes
(``BLACKBOXES_<unit>`` in ``syn/Makefile``). Each black box is synthesized
once and linked into the parent for timing, and one with many instances is
linked as the timing model of its own netlist (model in the table). The store
group and the store shell are cut into slices before ABC maps them
(``syn/synth_partition.tcl``, ``syn/synth_slices.tcl``). These runs take from
minutes to about an hour each and up to 6.5 GB. The whole store takes about
two hours with its group and commit unit.

Every row comes from runs with the block reset timed. The store, the window
and the engine array with the conflict record ran in one ``make synth
UNITS="msn_hd_syndrome_store msn_hd_window msn_hd_engine_array"``, which took
3 hours 57 minutes and at most 6.5 GB on a machine shared with a regression
and a layout. The decoder then links the four units as port models and is
timed by ``make synth UNITS=msn_fec_hd`` (Top level).

==========================  ======================================================================  ==========  =======  ======  ================  =====================================================================================================================  ===========================================================================
Unit                        Black boxes                                                             Cells       Flops    Macros  Worst slack (ps)  Worst path                                                                                                             Make target
==========================  ======================================================================  ==========  =======  ======  ================  =====================================================================================================================  ===========================================================================
``msn_hd_conflict_record``  none                                                                    83,818      0        0       894               ``i_valid`` to ``o_record``, 30 levels                                                                                 ``make synth UNITS=msn_hd_conflict_record``
``msn_hd_engine_array``     ``msn_hd_engine`` (model), ``msn_hd_conflict_record``                   3,130,746   133,511  0       84                ``i_flush`` to ``slot_record`` of record 1, 34 levels (register to register 682)                                       ``make synth UNITS=msn_hd_engine_array``
``msn_hd_synd_group``       none                                                                    667,427     23,616   0       582               ``i_cross_column_enable`` to a slot register, 21 levels, after repair with input buffers (register to register 1,896)  ``make synth UNITS=msn_hd_syndrome_store``
``msn_hd_synd_commit``      none                                                                    544,692     5,866    0       711               ``o_valid`` register to ``o_row_hits``, 11 levels (register to register 1,917)                                         ``make synth UNITS=msn_hd_synd_commit``
``msn_hd_syndrome_store``   ``msn_hd_synd_group`` (model), ``msn_hd_synd_commit`` (model)           6,674,931   200,174  0       537               after repair, a commit unit hit port to a group input                                                                  ``make synth UNITS=msn_hd_syndrome_store``
``msn_hd_window_bank``      none                                                                    607         104      1       1,186             ``i_commit_rd`` to ``valid_r``, 11 levels (register to register 1,853)                                                 ``make synth UNITS="msn_hd_window_plane msn_hd_window_band msn_hd_window"``
``msn_hd_window_plane``     ``msn_hd_window_bank`` (model)                                          631,057     106,508  1,024   1,185             ``i_clear_slot`` to a bank clear input, 6 levels (register to register 1,721)                                          the same
``msn_hd_window_band_row``  none                                                                    20,153      1,024    0       1,139             ``i_land_band`` to a band register, 10 levels (register to register 1,942)                                             the same
``msn_hd_window_band``      ``msn_hd_window_band_row`` (model)                                      1,290,293   65,594   0       675               ``i_release`` to ``o_col_fill_en``, 5 levels (register to register 1,573)                                              the same
``msn_hd_window_out``       none                                                                    290,540     13,023   0       885               ``row_r`` to ``o_release``, 13 levels (register to register 1,049)                                                     the same
``msn_hd_window``           ``msn_hd_window_plane``, ``msn_hd_window_band``, ``msn_hd_window_out``  3,357,883   306,544  2,368   853               ``u_out/row_r`` to the fill read enable of a column plane bank, 30 levels (register to register)                       the same
``msn_hd_decoder``          the scheduler, store, engine array and window (models)                  13,172,342  641,113  2,368   334               after repair, ``i_beat`` through the scheduler model to ``o_cfg_take`` (register to register 661)                      ``make synth UNITS=msn_fec_hd``
==========================  ======================================================================  ==========  =======  ======  ================  =====================================================================================================================  ===========================================================================

* The conflict record is combinational and has no port budget, so its slack
  is the period less its delay, from the timing step of its own target. Its
  synthesis takes 15 minutes and 1.3 GB. The engine array times it again
  from register to register.
* The engine array meets the period by 84 ps on the flush input with its
  port budget through a conflict record. The decoder drives that input from
  a register, and there the path meets by 661 ps.
* Repaired without placement, the decoder left the 300 fF reset net of the
  engine array model on one input buffer and missed by 141 ps, so it is
  repaired with ``-pre_placement`` like the store and the window. The repair
  then inserts 37 buffers. With its 30% input budget the block reset meets
  by 957 ps into the window, 1,064 ps into the engine array, 1,205 ps into
  the scheduler and 1,216 ps into the store.
* Before repair the syndrome store meets the period by only 60 ps, because
  one ``check_mask_r`` bit of a check slice drives 1,140 pins through a
  single buffer. OpenROAD ``repair_design -pre_placement`` inserts 36,779
  buffers, and the store then meets by 537 ps. In the commit unit the
  ``o_valid`` register drives 242 pins with a 495 ps slew.
* ABC drives the inverted clear of a slot, which feeds all 64 index units of
  a store group, from one small buffer, so the group meets the period only
  after its inputs are buffered.
* The store group and the commit unit are linked as port models
  (``syn/port_model.tcl``), written from the slack of each port, because
  ``write_timing_model`` had not finished a group after 19 minutes. These
  models have no hold arcs.
* A store group built from 64 copies of a module for one index unit
  synthesizes far faster than the sliced group. Verilator repeats the cones
  that feed every copy and could not compile the store testbench built from
  it, so the design keeps the sliced group.
* The plane, the band and the whole window are timed after ``repair_design
  -pre_placement`` has buffered the nets into their 1,024 bank and 64 row
  models, and their rows give the figures after repair. Before repair the
  plane and the window miss by 13,781 ps and the band by 396 ps. The repair
  inserts 9,447 buffers in a plane and 161,771 in the whole window.
* The buffer trees of the store and the window will change once the banks
  and index units are placed.

SD units
~~~~~~~~

The SD engine is about 483,000 generic cells (16 engines would be about
7.7 M), so it is built from its five stages as black boxes, with its 16
algebra units linked as a timing model. The decoder takes its 16 engines as
the engine model. The buffers, the output unit and the decoder hold the
macros of the SD build, whose pin loads ABC does not see when it sizes their
drivers, so these three are also timed after OpenROAD ``repair_design``
(``repaired.rpt``). The repair found slew
violations on 64 nets of the buffers, 16 of the output unit and 83 of the
decoder, and inserted no buffer. It resized 6 cells of the decoder. The
input buffer that the repair gives ``i_rst_n`` adds 103 ps, so after repair
the decoder's worst path starts at ``i_rst_n`` (before repair it meets by
567 ps from ``i_srst``). The rows give the figures after repair. Every SD
unit meets 450 MHz before placement with the block reset timed. The rows come
from one run of ``make synth BUILD_SD=1 UNITS=msn_fec_sd``, which took
94 minutes and at most 3.7 GB. The units that the SD top shares with the HD
build, synthesized at SD parameters in the same run, meet 450 MHz by 377 ps
(the ingress) or more.

========================  ========================================================================  =========  =======  ======  ================  =======================================  ======  =========================  ==========================================================================
Unit                      Black boxes                                                               Cells      Flops    Macros  Worst slack (ps)  Worst path                               Levels  Register to register (ps)  Make target
========================  ========================================================================  =========  =======  ======  ================  =======================================  ======  =========================  ==========================================================================
``msn_sd_eng_select``     none                                                                      33,810     2,580    0       858               ``i_mag`` to ``level1_r``                20      1,166                      ``make synth UNITS="msn_sd_engine msn_sd_decoder msn_sd_encoder"``
``msn_sd_eng_syndrome``   none                                                                      6,228      417      0       962               ``i_lrp`` to ``o_synd1`` register        13      1,918                      the same
``msn_sd_eng_algebra``    none                                                                      1,715      45       0       372               ``i_synd1`` to ``inv_cube_r``            25      1,138                      the same
``msn_sd_eng_metric``     none                                                                      42,552     861      0       810               ``i_lrp`` to ``term_undo_r``             17      1,367                      the same
``msn_sd_eng_extrinsic``  none                                                                      172,316    8,576    0       794               ``i_lrp`` to ``mask_r``                  16      1,385                      the same
``msn_sd_engine``         the five stages, ``msn_sd_eng_algebra`` (model)                           340,151    31,343   0       667               ``i_half`` to ``soft_r``                 18      938                        the same
``msn_sd_dec_buffers``    none                                                                      644,953    39,822   512     1,227             ``i_rst_n`` to a macro read enable       3       1,468                      ``make synth UNITS="msn_sd_dec_output msn_sd_dec_buffers msn_sd_decoder"``
``msn_sd_dec_output``     none                                                                      139,975    11,739   128     844               ``i_decision`` to ``u_check.row_bad_r``  14      1,156                      the same
``msn_sd_decoder``        ``msn_sd_engine`` (model), ``msn_sd_dec_buffers``, ``msn_sd_dec_output``  6,235,145  553,534  640     474               ``i_rst_n`` to ``o_lof_frame``           9       1,143                      ``make synth BUILD_SD=1 UNITS=msn_fec_sd``
``msn_sd_encoder``        none                                                                      104,618    17,031   0       847               ``i_srst`` to ``o_beat_ready``           2       1,624                      ``make synth BUILD_SD=1 UNITS=msn_fec_sd``
========================  ========================================================================  =========  =======  ======  ================  =======================================  ======  =========================  ==========================================================================

The encoder is measured with its output ready slice. Every macro control pin
of the buffers and the output unit is driven by one flop of
``msn_sd_ram_group``, or by one AND2 that holds the macros idle in reset,
with at most 16 macro loads. The copies carry ``(* keep *)`` so that Yosys
does not merge them.

Top level
~~~~~~~~~

Each top is timed from its own netlist, with every unit linked as the timing
model of its own netlist, so that every path between units sees its real
driver and load. The models of the small units come from OpenSTA
``write_timing_model`` and keep the paths that pass through a unit. The
decoders and their large units are modelled from the slack of each port, with
a combinational arc for every input that reaches an output
(``syn/port_model.tcl``). The top's own ports keep the 30% budget. Hold arcs
are written only in the models of the small units, so hold between units is
left to layout.

==============  ============  =======  ======  ================  ==================================================  ====================================================================  ==========================================
Top             Cells         Flops    Macros  Worst slack (ps)  Worst path                                          Worst path between units (ps)                                         Make target
==============  ============  =======  ======  ================  ==================================================  ====================================================================  ==========================================
``msn_fec_sd``  7,153,064     679,697  738     513               ``i_paddr`` through ``msn_regs`` to ``o_pslverr``   978, frame builder register through ``o_pop`` into the ingress queue  ``make synth BUILD_SD=1 UNITS=msn_fec_sd``
``msn_fec_hd``  14,801,918    797,591  2,466   486               ``i_paddr`` through ``msn_regs`` to ``o_prdata``    833, deframer register through ``o_beat`` into the decoder            ``make synth UNITS=msn_fec_hd``
==============  ============  =======  ======  ================  ==================================================  ====================================================================  ==========================================

In the SD top the block reset meets by 1,538 ps from ``i_rst_n`` to the 13
copy registers and by 1,406 ps or more from each copy into its unit (the
decoder's). The port gate of ``o_irq`` is its worst path from ``i_rst_n``
(861 ps).

In the HD top the block reset meets by 1,538 ps from ``i_rst_n`` to the 13
copy registers and by 1,160 ps or more from each copy (the register block's
copy, through the block to ``o_prdata``). The decoder's copy meets by
1,534 ps. Its run, ``make synth UNITS=msn_fec_hd``, needs every HD
unit synthesized first. We ran the three large units and the small units as
two ``make synth`` runs side by side, and then ``make synth
UNITS=msn_fec_hd``, which found their reports and netlists up to date,
synthesized and repaired the decoder, timed the top and passed every one of
its 26 unit reports.

The paths between units that the design review names (R6-3) all meet in
``make synth BUILD_SD=1 UNITS=msn_fec_sd`` and ``make synth
UNITS=msn_fec_hd``. In the HD top each figure is the worst path through the
named pin:

========================================  ===========================================  ==========
Path                                      HD end point                                 Slack (ps)
========================================  ===========================================  ==========
Frame builder ``o_pop``                   ingress queue (``i_pop``)                    978
Register block ``o_rx_srst``              decoder ``i_srst``                           1,106
Encoder ``o_beat_ready``                  frame builder ``i_beat_ready``               1,555
Deframer ``o_beat_valid``                 decoder ``i_beat_valid``                     968
Aligner ``o_frame_start``                 deframer ``i_frame_start``                   1,560
========================================  ===========================================  ==========

In the SD top:

=======================================================================================================================================  ==========
Path                                                                                                                                     Slack (ps)
=======================================================================================================================================  ==========
Frame builder ``o_pop`` into the ingress queue, from a builder register (the ingress head register through ``i_head_valid`` is shorter)  978
Register block ``o_rx_srst`` into the decoder's reset flops                                                                              1,378
Encoder ``o_beat_ready`` slice register into the frame builder                                                                           1,585
Deframer ``o_beat_valid`` through the decoder to ``o_lof_frame`` and the performance monitor                                             1,600
Aligner ``o_frame_start`` through the decoder to ``o_overrun`` and the register block                                                    1,941
=======================================================================================================================================  ==========

Layout
------

``make pnr`` lays out each block in ``BLOCKS`` of ``syn/Makefile`` on its
own. ``syn/pnr_report.tcl`` then times the routed design from
``6_final.odb`` and its parasitics at the slow (WC) and fast (BC) corners.
Every port has a maximum and a minimum delay. The minimum input delay
includes 100 ps of clock latency for the launching register in the parent,
because with an ideal clock at the port, inputs that reach a register or a
macro pin through little logic miss hold behind the clock tree, and hold
repair stops at its buffer limit. A block that stops after placement is timed
from its placed database with estimated parasitics and ideal clocks, and
still fails the target. A block that stops after global routing gives the
flow's own report of that step (global routing parasitics, propagated clocks,
corner of the worst path in brackets).

A routed block passes only when all four worst slacks (setup and hold at WC
and BC) are 0 or more, the router reports no violation, every signal net
with two or more pins has a routed wire in ``6_final.odb``, and the flow
exited without an error. Otherwise its line in ``pnr.rpt`` carries
``FAILED`` with the reasons, still with every figure, and ``make pnr``
fails. ``make pnr`` lays out and reports every block of ``BLOCKS`` before it
fails on any of them.

Detailed routing runs on ``PNR_CORES`` threads (2 by default), because its
memory grows with the thread count. On two threads the SD select stage
peaked at 9.3 GB and took 94 minutes, the band row 7.1 GB and 58 minutes, and
the performance monitor 4.96 GB. On three threads the HD engine took 68
minutes at 6.9 GB, the SD syndrome stage 45 minutes at 2.9 GB and the store
index unit 48 minutes at 3.4 GB. Every row below comes from the present
config and SDC, and the ten routed blocks pass the gate with no unrouted
net.

==========================  ==================  ========  ==============  =======================  ======================  =====================  ==========================================
Block                       Cells               Core use  Last step       Setup slack WC, BC (ps)  Hold slack WC, BC (ps)  Router DRC violations  Make target
==========================  ==================  ========  ==============  =======================  ======================  =====================  ==========================================
``msn_regs``                4,611               30%       routed          135, 491                 34, 48                  0                      ``make pnr BLOCKS=msn_regs``
``msn_perf_mon``            11,431              50%       routed          961, 1,255               23, 44                  0                      ``make pnr BLOCKS=msn_perf_mon``
``msn_hd_scheduler``        6,194               50%       routed          204, 587                 16, 34                  0                      ``make pnr BLOCKS=msn_hd_scheduler``
``msn_sd_eng_algebra``      1,654               50%       routed          237, 936                 33, 56                  0                      ``make pnr BLOCKS=msn_sd_eng_algebra``
``msn_hd_window_bank``      783                 20%       routed          1,131, 1,372             24, 25                  0                      ``make pnr BLOCKS=msn_hd_window_bank``
``msn_hd_window_band_row``  21,774              30%       routed          729, 1,152               78, 76                  0                      ``make pnr BLOCKS=msn_hd_window_band_row``
``msn_sd_eng_select``       35,460              50%       routed          869, 1,260               51, 50                  0                      ``make pnr BLOCKS=msn_sd_eng_select``
``msn_sd_eng_syndrome``     6,402               50%       routed          797, 1,204               16, 30                  0                      ``make pnr BLOCKS=msn_sd_eng_syndrome``
``msn_hd_synd_group_e1``    7,046               30%       routed          891, 1,219               77, 86                  0                      ``make pnr BLOCKS=msn_hd_synd_group_e1``
``msn_hd_engine``           24,339              50%       routed          311, 976                 51, 29                  0                      ``make pnr BLOCKS=msn_hd_engine``
``msn_sd_eng_metric``       42,567              50%       clock tree      not timed                not timed               not routed             ``make pnr BLOCKS=msn_sd_eng_metric``
``msn_hd_conflict_record``  83,818 (synthesis)  50%       synthesis       not timed                not timed               not routed             ``make pnr BLOCKS=msn_hd_conflict_record``
==========================  ==================  ========  ==============  =======================  ======================  =====================  ==========================================

* ``msn_regs`` needs the longer die edge of a 30% core use for its 1,353
  ports, the band row for its 3,100 ports and the store index unit for its
  1,933 ports. The window bank needs the height of its macro.
* Hold repair added 3,016 buffers to the SD select stage, on the inputs of
  its first sort level. Clock tree synthesis gave the HD engine 45 hold
  buffers.
* The store is cut into the cones of its index units only inside synthesis,
  so there is no module for one index unit. We lay out
  ``msn_hd_synd_group_e1``, the group with E = 1 at the product GF(2^10),
  four syndromes, nine slots and eight beat rows. That is one index unit
  with its slot registers, ingest chain and crossing terms. Its crossing
  parity trees take one engine instead of 64, so the cone into the slot
  registers is shallower than in the product group.
* The SD metric stage is not routed. Global routing at 50% core use ended
  with congestion (GRT-0116, 11,849 overflowed tracks at 89% use of the
  routing resources after 89 extra iterations), so ``make pnr`` fails it at
  clock tree synthesis, its last completed step, after 1 hour 52 minutes. A
  run at 30% core use still had overflow after 46 extra iterations of global
  routing and was stopped there, so it gives no result.
* The conflict record is to stop after global placement
  (``PNR_STOP_msn_hd_conflict_record``), because routing 83,818 cells does
  not fit the memory of the build machine, and it has not reached that
  step. Setup repair in the floorplan step starts from -413 ps on
  ``o_record`` before any buffering, because the SDC gives a combinational
  block an input and an output budget of 30% of the period each and leaves
  888 ps for its paths. The step has not completed, also with repair limited
  to the worst 5% of the failing outputs (``TNS_END_PERCENT=5``). The record
  keeps its ``make synth`` figure.

The units below are not laid out. A layout on the 24 GB build machine holds
about 60,000 cells, and the cell counts are those of ``make synth``. Where a
part of a unit is laid out in its place, the table names it. The SD builds of
the shared units are not laid out either.

=========================  =====================  =============================================================================================
Unit                       Cells                  Laid out in its place
=========================  =====================  =============================================================================================
``msn_fec_hd``             14,801,918             none
``msn_fec_sd``             7,153,064              none
``msn_hd_decoder``         13,172,342             none
``msn_hd_syndrome_store``  6,674,931              none
``msn_hd_synd_group``      667,427                ``msn_hd_synd_group_e1``
``msn_hd_synd_commit``     544,692                none
``msn_hd_engine_array``    3,130,746              ``msn_hd_engine``, ``msn_hd_conflict_record``
``msn_hd_window``          3,357,883              none
``msn_hd_window_plane``    631,057                ``msn_hd_window_bank``
``msn_hd_window_band``     1,290,293              ``msn_hd_window_band_row``
``msn_hd_window_out``      290,540                none
``msn_hd_encoder``         815,789                none
``msn_frame_builder``      192,144                none
``msn_rx_egress``          143,526                none
``msn_rx_deframer``        130,118                none
``msn_rx_aligner``         123,592                none
``msn_tx_ingress``         104,523                none
``msn_tx_gearbox``         93,175                 none
``msn_sd_decoder``         6,228,951              none
``msn_sd_dec_buffers``     644,953                none
``msn_sd_dec_output``      139,975                none
``msn_sd_engine``          340,151                ``msn_sd_eng_select``, ``msn_sd_eng_syndrome``, ``msn_sd_eng_algebra``, ``msn_sd_eng_metric``
``msn_sd_eng_extrinsic``   172,316                none
``msn_sd_encoder``         104,618                none
=========================  =====================  =============================================================================================

The receive latency unit and the PRBS checker (1,128 and 11,839 cells in the
gate-level check) are small enough but are not in the layout list.

Gate-level reset check
----------------------

``make gls`` simulates each unit netlist that ``make synth`` left in its work
folder (``build/syn`` and ``build/syn_sd``) in Icarus,
with the ASAP7 cell models, the netlists of its black boxes linked, and a
model of ``fakeregfile_128x64`` at the pins of its Liberty view
(``dv/tb/gls/``). Every flop and macro word starts X. The inputs are held at
0 and the ready inputs at 1, the clock runs, and ``i_rst_n`` is low for one
cycle, the shortest reset of the specification. Every control
output must then be 0 or 1 in each of the 16 cycles after the release.
Control outputs are all outputs except the payload and the fields that a
valid qualifies, which ``dv/tb/gls/run_gls.py`` lists per unit. The line of a
unit also names the data outputs that were still X.

Icarus needs about 10.5 kB per cell to compile a netlist, more than it needs
to run it, and the SD deframer (263,811 cells) peaked at 2.76 GB. Units above
270,000 cells, black boxes included, do not fit in 3 GB and are not run. A
unit of ``GLS_UNITS`` without a netlist, a netlist that does not compile or
simulate, and a unit over ``GLS_MAX_CELLS`` fail the target. ``GLS_UNITS``
is the unit list of the netlist test of each build, and a listed unit without
a netlist is synthesized first. The units marked not run below are not in
that list.

Cells here are those of the netlist that the check reads, standard cells and
macros, black boxes included. A unit that ``make synth`` repairs has fewer
here than in the synthesis tables, which give its figures after repair. Time
is compile and simulation.

==========================  =====  ===================  =======================  ========  ================  =======================
Unit                        Build  Cells                Result                   Time (s)  Peak memory (MB)  Make target
==========================  =====  ===================  =======================  ========  ================  =======================
``msn_regs``                HD     3,470                pass                     1         53                ``make gls``
``msn_perf_mon``            HD     10,245               pass                     2         121               ``make gls``
``msn_tx_ingress``          HD     104,587              pass                     20        1,056             ``make gls``
``msn_frame_builder``       HD     192,144              pass                     56        1,968             ``make gls``
``msn_hd_encoder``          HD     815,789 (synthesis)  not run, too large                                   ``make gls``
``msn_tx_gearbox``          HD     93,175               pass                     17        1,007             ``make gls``
``msn_rx_aligner``          HD     123,592              pass                     26        1,219             ``make gls``
``msn_rx_deframer``         HD     130,118              pass                     23        1,389             ``make gls``
``msn_rx_egress``           HD     143,560              pass                     29        1,463             ``make gls``
``msn_rx_latency``          HD     1,128                pass                     0         31                ``make gls``
``msn_prbs_checker``        HD     11,839               pass                     2         159               ``make gls``
``msn_hd_scheduler``        HD     6,492                pass                     1         84                ``make gls``
``msn_hd_engine``           HD     25,591               pass                     4         274               ``make gls``
``msn_hd_conflict_record``  HD     83,818               pass, no control output  15        856               ``make gls``
``msn_hd_engine_array``     HD     3,130,746            not run, too large                                   ``make gls``
``msn_hd_synd_group``       HD     619,238              not run, too large                                   ``make gls``
``msn_hd_synd_commit``      HD     544,692              not run, too large                                   ``make gls``
``msn_hd_syndrome_store``   HD     6,245,466            not run, too large                                   ``make gls``
``msn_hd_window_bank``      HD     608                  pass, no control output  1         27                ``make gls``
``msn_hd_window_band_row``  HD     20,153               pass, no control output  6         213               ``make gls``
``msn_hd_window_plane``     HD     622,634              not run, too large                                   ``make gls``
``msn_hd_window_band``      HD     1,290,115            not run, too large                                   ``make gls``
``msn_regs``                SD     3,096                pass                     0         51                ``make gls``
``msn_perf_mon``            SD     10,245               pass                     1         121               ``make gls``
``msn_tx_ingress``          SD     104,587              pass                     15        1,056             ``make gls``
``msn_frame_builder``       SD     192,145              pass                     45        1,968             ``make gls``
``msn_sd_encoder``          SD     104,618              pass                     16        1,141             ``make gls``
``msn_tx_gearbox``          SD     71,234               pass                     9         767               ``make gls``
``msn_rx_aligner``          SD     40,171               pass                     6         444               ``make gls``
``msn_rx_deframer``         SD     263,811              pass                     49        2,763             ``make gls``
``msn_sd_eng_select``       SD     33,810               pass, no control output  4         375               ``make gls``
``msn_sd_eng_syndrome``     SD     6,228                pass, no control output  1         87                ``make gls``
``msn_sd_eng_algebra``      SD     1,715                pass, no control output  0         37                ``make gls``
``msn_sd_eng_metric``       SD     42,552               pass, no control output  6         466               ``make gls``
``msn_sd_eng_extrinsic``    SD     172,316              pass, no control output  24        1,728             ``make gls``
``msn_sd_engine``           SD     340,151              not run, too large                                   ``make gls``              
``msn_sd_dec_buffers``      SD     645,465              not run, too large                                   ``make gls``              
``msn_sd_dec_output``       SD     140,103              pass                     64        1,545             ``make gls``              
``msn_rx_egress``           SD     115,088              pass                     19        1,180             ``make gls``
``msn_rx_latency``          SD     1,143                pass                     0         31                ``make gls``
``msn_prbs_checker``        SD     11,839               pass                     2         159               ``make gls``
``msn_sd_decoder``          SD     6,229,591            not run, too large                                   ``make gls``              
==========================  =====  ===================  =======================  ========  ================  =======================

* ``o_rx_tuser`` is a control output. The egress FIFO resets it, so that it
  is known before the first client word.
* The window output unit (290,540 cells in ``make synth``), the whole
  window, the HD decoder and both tops are larger than the limit and are
  not run. The HD encoder row gives its ``make synth`` count.
* The rows of the 13 HD and 16 SD units of ``GLS_UNITS`` come from one run
  of ``make gls`` on the present RTL. The window bank, band row and SD output
  unit were checked in an earlier run, when their netlists were in the work
  folder, and their RTL has changed since only in assertions.
* One HD and one SD top-level test run with the smaller unit netlists in
  place of their RTL (test plan, Netlist test). The whole tops have not run
  as netlists.
