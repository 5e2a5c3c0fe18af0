rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeregfile_64x64.sv
