// Simulation models of the ASAP7 SRAM macros and the bit-flip package.
dv/models/ilx_sram_fault_pkg.sv
dv/models/ilx_sram_sp_model.sv
dv/models/ilx_sram_1r1w_model.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x21.sv
dv/models/fakeram7_64x25.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram7_64x28.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
