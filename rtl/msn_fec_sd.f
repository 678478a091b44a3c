rtl/msn_pkg.sv
rtl/msn_sd_pkg.sv
rtl/msn_sd_enc_row_parity.sv
rtl/msn_sd_enc_column.sv
rtl/msn_sd_encoder.sv
rtl/msn_sd_eng_select.sv
rtl/msn_sd_eng_syndrome.sv
rtl/msn_sd_eng_algebra.sv
rtl/msn_sd_eng_metric.sv
rtl/msn_sd_eng_extrinsic.sv
rtl/msn_sd_engine.sv
