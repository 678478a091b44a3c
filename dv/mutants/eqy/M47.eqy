# Internal nets are purged, which cuts the partitions from about 6,200 to under 700
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column
opt_clean -purge

[strategy sat]
use sat
depth 5
