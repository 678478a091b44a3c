[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/msn_pkg.sv @GOLD@/rtl/msn_sd_pkg.sv @GOLD@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/msn_pkg.sv @GATE@/rtl/msn_sd_pkg.sv @GATE@/rtl/msn_sd_enc_column.sv --top msn_sd_enc_column
prep -top msn_sd_enc_column

# One partition per lane of parity row selects. Bit by bit they made 6,144 of the 6,194 partitions.
[collect *]
join *by_beat

# ABC proves every partition after structural hashing. With the SAT strategy on all but the remainder
# XOR trees, the proof took 300 s of processor time, against 190 s.
[strategy abc]
use sby
engine abc pdr
