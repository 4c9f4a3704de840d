fakeram_256x64.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
