rtl/mem/sim/fakeregfile_128x64.sv
rtl/mem/sim/fakeram7_2048x39.sv
rtl/mem/sim/fakeram7_128x64.sv
