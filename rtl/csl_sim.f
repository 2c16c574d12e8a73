rtl/sim/fakeram7_64x256.sv
formal/csl_store_watch.sv
formal/csl_load_watch.sv
formal/csl_lq_watch.sv
formal/csl_bank_slot_watch.sv
formal/csl_bank_load_watch.sv
formal/csl_order_watch.sv
formal/csl_check_watch.sv
formal/csl_stb1_watch.sv
formal/csl_ready_watch.sv
formal/csl_replay_watch.sv
