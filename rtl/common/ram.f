rtl/common/cmr_ram_1p.sv
rtl/common/cmr_ram_1r1w.sv
rtl/models/fakeram_512x8.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
