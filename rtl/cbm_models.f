models/cbm_fakeram_model.sv
models/fakeram7_64x256.sv
models/fakeram7_256x32.sv
models/fakeram7_2048x39.sv
