dv/common/macros/fakeram7_256x256.sv
dv/common/macros/fakeram7_64x256.sv
dv/common/macros/fakeregfile_64x64.sv
dv/common/macros/fakeregfile_128x64.sv
