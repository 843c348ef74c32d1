rtl/models/fakeregfile_64x64.sv
rtl/models/fakeram7_2048x39.sv
