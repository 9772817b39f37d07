dv/macros/fakeregfile_128x64.sv
dv/macros/fakeram_256x64.sv
