ilc_fakeram_model.sv
ilc_fakeregfile_model.sv
fakeram_256x128.sv
fakeram7_64x256.sv
fakeram7_256x256.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
