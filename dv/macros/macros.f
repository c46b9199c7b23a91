+incdir+rtl/common
dv/macros/fakeregfile_model.sv
dv/macros/fakeram7_model.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
