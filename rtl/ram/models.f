rtl/ram/models/fakeram_256x128.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_32x46.sv
