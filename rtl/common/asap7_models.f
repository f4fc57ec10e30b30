rtl/common/asap7/fakeram_512x8.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeregfile_32x46.sv
