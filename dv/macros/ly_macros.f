ly_model_regfile.sv
ly_model_sram.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeram_64x22.sv
fakeram_256x64.sv
fakeram7_64x256.sv
