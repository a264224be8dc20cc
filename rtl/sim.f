rtl/sim/fakeram7_128x64.v
rtl/sim/fakeram7_256x256.v
rtl/sim/fakeram7_256x32.v
rtl/sim/fakeram7_64x256.v
rtl/sim/fakeregfile_128x64.v
rtl/sim/fakeregfile_32x46.v
rtl/sim/fakeregfile_64x64.v
