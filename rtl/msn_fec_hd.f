rtl/msn_pkg.sv
rtl/msn_gf_tables_pkg.sv
rtl/msn_gf_pkg.sv
rtl/msn_hd_engine_pkg.sv
rtl/msn_hd_conflict_pkg.sv
rtl/msn_hd_sched_pkg.sv
rtl/ram/msn_ram_1r1w.sv
rtl/msn_regs.sv
rtl/msn_perf_mon.sv
rtl/msn_tx_ingress.sv
rtl/msn_tx_hdr_encoder.sv
rtl/msn_tx_scrambler.sv
rtl/msn_tx_scrambler_step.sv
rtl/msn_tx_prbs.sv
rtl/msn_prbs_checker.sv
rtl/msn_beat_skid.sv
rtl/msn_frame_row_mapper.sv
rtl/msn_frame_beat_queue.sv
rtl/msn_frame_beat_pipe.sv
rtl/msn_frame_sequencer.sv
rtl/msn_frame_builder.sv
rtl/msn_hd_enc_reduce.sv
rtl/msn_hd_enc_residue.sv
rtl/msn_hd_enc_row_parity.sv
rtl/msn_hd_encoder.sv
rtl/msn_tx_gearbox.sv
rtl/msn_rx_align_first.sv
rtl/msn_rx_align_hunt.sv
rtl/msn_rx_align_check.sv
rtl/msn_rx_align_ctrl.sv
rtl/msn_rx_aligner.sv
rtl/msn_hdr_decoder.sv
rtl/msn_rx_deframe_gearbox.sv
rtl/msn_rx_deframe_hdr_extract.sv
rtl/msn_rx_deframe_tracker.sv
rtl/msn_rx_deframe_ctrl.sv
rtl/msn_rx_deframer.sv
rtl/msn_rx_egress_descramble.sv
rtl/msn_rx_egress_slots.sv
rtl/msn_rx_egress_bip.sv
rtl/msn_rx_egress_fifo.sv
rtl/msn_rx_egress.sv
rtl/msn_hd_engine_locator.sv
rtl/msn_hd_engine_roots.sv
rtl/msn_hd_engine_position.sv
rtl/msn_hd_engine.sv
rtl/msn_hd_conflict_tally.sv
rtl/msn_hd_conflict_record.sv
rtl/msn_hd_conflict_pair.sv
rtl/msn_hd_conflict_decide.sv
rtl/msn_hd_engine_array.sv
rtl/msn_hd_synd_pkg.sv
rtl/msn_hd_synd_group.sv
rtl/msn_hd_synd_array.sv
rtl/msn_hd_synd_ingest.sv
rtl/msn_hd_synd_commit.sv
rtl/msn_hd_syndrome_store.sv
rtl/msn_hd_window_bank.sv
rtl/msn_hd_window_plane.sv
rtl/msn_hd_window_data.sv
rtl/msn_hd_window_band_row.sv
rtl/msn_hd_window_band.sv
rtl/msn_hd_window_out.sv
rtl/msn_hd_window.sv
rtl/msn_hd_sched_timer.sv
rtl/msn_hd_sched_blocks.sv
rtl/msn_hd_sched_slots.sv
rtl/msn_hd_sched_output.sv
rtl/msn_hd_scheduler.sv
rtl/msn_hd_decoder.sv
rtl/msn_rx_latency.sv
rtl/msn_fec_hd.sv
