rtl/mem/model/fakeram7_256x256.sv
rtl/mem/model/fakeram7_256x32.sv
rtl/mem/model/fakeram7_64x256.sv
rtl/mem/model/fakeregfile_128x64.sv
