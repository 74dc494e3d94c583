dv/models/fakeram7_128x64.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
