syn/macros/tdpd_fakeram_core.sv
syn/macros/fakeram_256x128.sv
syn/macros/fakeram7_64x256.sv
syn/macros/fakeram7_128x64.sv
syn/macros/fakeram7_256x32.sv
syn/macros/fakeregfile_64x64.sv
