rtl/sim/fakeram7_64x256.sv
