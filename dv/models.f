dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeregfile_128x64.sv
