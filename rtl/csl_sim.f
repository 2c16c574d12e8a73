rtl/sim/fakeram7_64x256.sv
formal/csl_store_watch.sv
formal/csl_load_watch.sv
