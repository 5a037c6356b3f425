// Behavioral models of the ASAP7 macros, for simulation and lint only
rtl/common/asap7/sim/kn_asap7_fakeram_model.sv
rtl/common/asap7/sim/kn_asap7_fakeregfile_model.sv
rtl/common/asap7/sim/fakeram7_64x21.sv
rtl/common/asap7/sim/fakeram7_64x25.sv
rtl/common/asap7/sim/fakeram7_64x28.sv
rtl/common/asap7/sim/fakeram7_64x256.sv
rtl/common/asap7/sim/fakeram7_128x64.sv
rtl/common/asap7/sim/fakeram7_256x32.sv
rtl/common/asap7/sim/fakeram7_256x34.sv
rtl/common/asap7/sim/fakeram7_256x256.sv
rtl/common/asap7/sim/fakeram7_2048x39.sv
rtl/common/asap7/sim/fakeregfile_32x46.sv
rtl/common/asap7/sim/fakeregfile_64x64.sv
rtl/common/asap7/sim/fakeregfile_128x64.sv
