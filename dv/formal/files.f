msn_pkg.sv
msn_hd_synd_pkg.sv
msn_hd_synd_group.sv
msn_hd_synd_array.sv
msn_hd_synd_ingest.sv
msn_hd_synd_commit.sv
msn_hd_syndrome_store.sv
msn_fv_synd_store.sv
