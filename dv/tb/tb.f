+incdir+dv/tb
dv/tb/msn_tb_pkg.sv
dv/tb/msn_tb_apb_master.sv
dv/tb/msn_tb_client_source.sv
dv/tb/msn_tb_client_sink.sv
dv/tb/msn_tb_line_sink.sv
dv/tb/msn_tb_rx_driver.sv
dv/tb/msn_tb_frame_monitor.sv
dv/tb/msn_tb_rx_dump.sv
dv/tb/msn_tb_reset_watch.sv
dv/tb/msn_tb_synd_invariant.sv
dv/tb/msn_tb_binds.sv
dv/tb/tb_msn_fec_hd.sv
