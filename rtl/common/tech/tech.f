rtl/common/tech/gys_fakeram_model.sv
rtl/common/tech/gys_fakeregfile_model.sv
rtl/common/tech/fakeram7_128x64.sv
rtl/common/tech/fakeram7_2048x39.sv
rtl/common/tech/fakeram7_256x256.sv
rtl/common/tech/fakeram_256x128.sv
rtl/common/tech/fakeram_256x64.sv
rtl/common/tech/fakeregfile_128x64.sv
rtl/common/tech/fakeregfile_32x46.sv
rtl/common/tech/fakeregfile_64x64.sv
