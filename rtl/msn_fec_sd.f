rtl/msn_pkg.sv
rtl/msn_sd_pkg.sv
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
rtl/msn_sd_enc_row_parity.sv
rtl/msn_sd_enc_column.sv
rtl/msn_sd_encoder.sv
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
rtl/msn_sd_eng_select.sv
rtl/msn_sd_eng_syndrome.sv
rtl/msn_sd_eng_algebra.sv
rtl/msn_sd_eng_metric.sv
rtl/msn_sd_eng_extrinsic.sv
rtl/msn_sd_engine.sv
rtl/msn_sd_dec_rotate.sv
rtl/msn_sd_ram_group.sv
rtl/msn_sd_dec_buffers.sv
rtl/msn_sd_dec_schedule.sv
rtl/msn_sd_dec_check.sv
rtl/msn_sd_dec_output.sv
rtl/msn_sd_decoder.sv
rtl/msn_rx_egress_descramble.sv
rtl/msn_rx_egress_slots.sv
rtl/msn_rx_egress_bip.sv
rtl/msn_rx_egress_fifo.sv
rtl/msn_rx_egress.sv
rtl/msn_rx_latency.sv
rtl/msn_fec_sd.sv
