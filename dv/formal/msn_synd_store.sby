[tasks]
index0
index1
index2
index3
index4
index5
index6
index7
cover

[options]
~cover: mode prove
~cover: depth 6
cover: mode cover
cover: depth 14

[engines]
# bitwuzla proves each index in about half the processor time of yices
smtbmc bitwuzla

[script]
index0: read_slang -DFORMAL -G CHECK_INDEX=0 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index1: read_slang -DFORMAL -G CHECK_INDEX=1 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index2: read_slang -DFORMAL -G CHECK_INDEX=2 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index3: read_slang -DFORMAL -G CHECK_INDEX=3 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index4: read_slang -DFORMAL -G CHECK_INDEX=4 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index5: read_slang -DFORMAL -G CHECK_INDEX=5 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index6: read_slang -DFORMAL -G CHECK_INDEX=6 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
index7: read_slang -DFORMAL -G CHECK_INDEX=7 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
cover: read_slang -DFORMAL -G CHECK_INDEX=0 -G CHECK_RECOMPUTE=0 -f files.f --top msn_fv_synd_store
prep -top msn_fv_synd_store

[files]
files.f
../../rtl/msn_pkg.sv
../../rtl/msn_hd_synd_pkg.sv
../../rtl/msn_hd_synd_group.sv
../../rtl/msn_hd_synd_ingest.sv
../../rtl/msn_hd_synd_commit.sv
../../rtl/msn_hd_synd_array.sv
../../rtl/msn_hd_syndrome_store.sv
msn_fv_synd_store.sv
