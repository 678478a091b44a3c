`verilator_config

// Each of the 16 Chase-Pyndiah engines otherwise gets its own copy of the generated C++.
hier_block -module "msn_sd_engine"
