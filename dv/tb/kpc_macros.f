dv/tb/macros/fakeram7_model.sv
dv/tb/macros/fakeram7_64x256.sv
dv/tb/macros/fakeram7_128x64.sv
