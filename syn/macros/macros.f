syn/macros/fakeram_256x128.sv
syn/macros/fakeram7_64x256.sv
syn/macros/fakeregfile_64x64.sv
