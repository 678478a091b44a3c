+incdir+dv/tb
dv/tb/msn_tb_pkg.sv
dv/tb/msn_tb_apb_master.sv
dv/tb/msn_tb_client_source.sv
dv/tb/msn_tb_client_sink.sv
dv/tb/msn_tb_sd_line.sv
dv/tb/msn_tb_sd_rx_dump.sv
dv/tb/msn_tb_sd_tx_dump.sv
dv/tb/msn_tb_reset_watch.sv
dv/tb/tb_msn_fec_sd.sv
