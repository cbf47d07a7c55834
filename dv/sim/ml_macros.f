dv/sim/fakeram7_128x64.sv
dv/sim/fakeram7_2048x39.sv
dv/sim/fakeram7_256x256.sv
dv/sim/fakeram7_256x32.sv
dv/sim/fakeram7_256x34.sv
dv/sim/fakeram7_64x256.sv
dv/sim/fakeram_256x128.sv
dv/sim/fakeram_256x64.sv
dv/sim/fakeram_512x8.sv
dv/sim/fakeregfile_128x64.sv
dv/sim/fakeregfile_32x46.sv
dv/sim/fakeregfile_64x64.sv
dv/sim/ml_sim_sram_1r1w.sv
dv/sim/ml_sim_sram_sp.sv
