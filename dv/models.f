dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x32.sv
