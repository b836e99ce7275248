rtl/lib/sim/fakeram7_256x256.v
rtl/lib/sim/fakeregfile_128x64.v
rtl/lib/sim/fakeregfile_64x64.v
