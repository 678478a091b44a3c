[tasks]
prove: default
cover: default
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

# bmc runs the properties without the state assertions, for the planted faults.
[script]
~bmc: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=5 msn_frame_beat_queue.sv msn_fv_beat_queue.sv --top msn_fv_beat_queue
bmc: read_slang -DFORMAL -G WIDTH=4 -G DEPTH=5 -G CHECK_STATE=0 msn_frame_beat_queue.sv msn_fv_beat_queue.sv --top msn_fv_beat_queue
prep -top msn_fv_beat_queue

[files]
../../rtl/msn_frame_beat_queue.sv
msn_fv_beat_queue.sv
