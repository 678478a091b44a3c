[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

# One partition per lane of parity row selects. Bit by bit they made 6,144 of the 6,194 partitions.
[collect *]
join *by_beat

# The remainder XOR trees defeat the SAT strategy, and ABC proves them after structural hashing
[strategy xor]
use sby
engine abc pdr
apply msn_sd_enc_column.remainder_in
apply msn_sd_enc_column.remainder_nxt

[strategy sat]
use sat
depth 5
