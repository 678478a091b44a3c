[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

# The input cone of o_ready, cut at the flip-flops, must hold no input port, so that ready is a
# register output in every task. bmc runs the properties without the state assertions, for the
# planted faults.
[script]
~bmc: read_slang -DFORMAL -G WIDTH=4 msn_beat_skid.sv msn_fv_beat_skid.sv --top msn_fv_beat_skid
bmc: read_slang -DFORMAL -G WIDTH=4 -G CHECK_STATE=0 msn_beat_skid.sv msn_fv_beat_skid.sv --top msn_fv_beat_skid
prep -flatten -top msn_fv_beat_skid
select -assert-none w:o_ready %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$aldffe,$dffsr,$dffsre i:* %i

[files]
../../rtl/msn_beat_skid.sv
msn_fv_beat_skid.sv
