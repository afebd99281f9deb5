dv/ram/ulm_ram_model.sv
dv/ram/fakeram7_256x32.sv
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeram_256x128.sv
dv/ram/fakeram7_64x256.sv
dv/ram/fakeram7_256x256.sv
