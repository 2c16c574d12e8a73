rtl/csl_stb2_find.sv
dv/unit/stb2_find/tb_csl_stb2_find.sv
