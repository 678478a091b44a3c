rtl/msn_pkg.sv
rtl/msn_sd_pkg.sv
rtl/msn_sd_enc_row_parity.sv
rtl/msn_sd_enc_column.sv
rtl/msn_sd_encoder.sv
