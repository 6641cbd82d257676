rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram_256x128.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/ICGx1_ASAP7_75t_R.sv
rtl/asap7/BUFx4_ASAP7_75t_R.sv
