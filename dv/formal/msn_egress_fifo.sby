[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 16

[engines]
smtbmc bitwuzla

# bmc runs the properties without the state assertions, for the planted faults.
[script]
~bmc: read_slang -DFORMAL -G DEPTH=8 msn_pkg.sv msn_ram_1r1w.sv msn_rx_egress_fifo.sv msn_fv_egress_fifo.sv --top msn_fv_egress_fifo
bmc: read_slang -DFORMAL -G DEPTH=8 -G CHECK_STATE=0 msn_pkg.sv msn_ram_1r1w.sv msn_rx_egress_fifo.sv msn_fv_egress_fifo.sv --top msn_fv_egress_fifo
prep -top msn_fv_egress_fifo

[files]
../../rtl/msn_pkg.sv
../../rtl/ram/msn_ram_1r1w.sv
../../rtl/msn_rx_egress_fifo.sv
msn_fv_egress_fifo.sv
