+incdir+dv/unit/stb2
rtl/csl_pkg.sv
rtl/csl_stb2_find.sv
rtl/csl_stb2_check.sv
rtl/csl_stb2_replay.sv
rtl/csl_stb2_complete.sv
rtl/csl_stb2_out.sv
rtl/csl_stb2_tail.sv
rtl/csl_stb2.sv
dv/unit/stb2/tb_stb2_model.sv
dv/unit/stb2/tb_stb2_pkg.sv
dv/unit/stb2/tb_stb2_env.sv
dv/unit/stb2/tb_stb2.sv
