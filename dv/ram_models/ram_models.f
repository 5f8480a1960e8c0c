dv/ram_models/fakeram7_256x34.sv
