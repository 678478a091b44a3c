[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

# The client word is cut to eight bits in a copy of the package, because the induction step did
# not finish in five minutes at 1024 bits. The unit only moves words, so the width does not change
# its control. bmc runs the properties without the state assertions, for the planted faults.
[script]
! sed 's/localparam int CLIENT_W = [0-9]*;/localparam int CLIENT_W = 8;/' msn_pkg.sv > msn_pkg_client8.sv
! grep -q "localparam int CLIENT_W = 8;" msn_pkg_client8.sv
~bmc: read_slang -DFORMAL msn_pkg_client8.sv msn_ram_1r1w.sv msn_tx_ingress.sv msn_fv_tx_ingress.sv --top msn_fv_tx_ingress
bmc: read_slang -DFORMAL -G CHECK_STATE=0 msn_pkg_client8.sv msn_ram_1r1w.sv msn_tx_ingress.sv msn_fv_tx_ingress.sv --top msn_fv_tx_ingress
prep -top msn_fv_tx_ingress

[files]
../../rtl/msn_pkg.sv
../../rtl/ram/msn_ram_1r1w.sv
../../rtl/msn_tx_ingress.sv
msn_fv_tx_ingress.sv
