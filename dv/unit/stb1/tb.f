rtl/csl_pkg.sv
rtl/csl_stb1.sv
dv/unit/stb1/csl_stb1_ref_pkg.sv
dv/unit/stb1/csl_stb1_tb.sv
