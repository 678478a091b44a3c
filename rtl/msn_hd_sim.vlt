`verilator_config

// Each of the 64 HD engines otherwise gets its own copy of the generated C++.
hier_block -module "msn_hd_engine"
