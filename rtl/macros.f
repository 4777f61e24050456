macros/fakeram7_256x256.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_256x34.sv
macros/fakeregfile_128x64.sv
