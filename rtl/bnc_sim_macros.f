// Simulation models of the ASAP7 RAM macros behind bnc_sp_ram, needed only
// when a build defines SYNTHESIS
rtl/common/sim/fakeram7_2048x39.sv
rtl/common/sim/fakeram7_256x32.sv
rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_64x256.sv
