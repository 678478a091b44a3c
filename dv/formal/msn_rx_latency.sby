[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 16

[engines]
smtbmc bitwuzla

# Stamps are cut to 6 bits in a copy of the package and word ordinals to 5 bits in a copy of the
# unit, because at 16 and 10 bits the induction step had not ended after ten minutes with yices or
# bitwuzla. The queue only carries them, so the widths leave its control unchanged. bmc runs the
# properties without the state assertions, for the planted faults.
[script]
! sed 's/localparam int LATENCY_W = [0-9]*;/localparam int LATENCY_W = 6;/' msn_pkg.sv > msn_pkg_stamp6.sv
! grep -q "localparam int LATENCY_W = 6;" msn_pkg_stamp6.sv
! sed 's/localparam int ORDINAL_W = [0-9]*;/localparam int ORDINAL_W = 5;/' msn_rx_latency.sv > msn_rx_latency_ordinal5.sv
! grep -q "localparam int ORDINAL_W = 5;" msn_rx_latency_ordinal5.sv
~bmc: read_slang -DFORMAL -G QUEUE=4 -G ORDINAL_W=5 msn_pkg_stamp6.sv msn_rx_latency_ordinal5.sv msn_fv_rx_latency.sv --top msn_fv_rx_latency
bmc: read_slang -DFORMAL -G QUEUE=4 -G ORDINAL_W=5 -G CHECK_STATE=0 msn_pkg_stamp6.sv msn_rx_latency_ordinal5.sv msn_fv_rx_latency.sv --top msn_fv_rx_latency
prep -top msn_fv_rx_latency

[files]
../../rtl/msn_pkg.sv
../../rtl/msn_rx_latency.sv
msn_fv_rx_latency.sv
