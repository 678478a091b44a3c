[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

[strategy sat]
use sat
depth 5
