dv/macro/fakeram7_256x256.sv
dv/macro/fakeregfile_32x46.sv
