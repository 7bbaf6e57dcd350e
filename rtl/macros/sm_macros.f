sm_macro_1r1w_model.sv
sm_macro_sp_model.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
fakeram7_2048x39.sv
fakeram7_256x256.sv
fakeram_256x128.sv
fakeram_256x64.sv
fakeram7_128x64.sv
fakeram7_256x32.sv
