dv/models/fakeram7_128x64.sv
dv/models/fakeram7_64x256.sv
