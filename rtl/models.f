rtl/models/fakeram7_128x64.v
rtl/models/fakeram7_2048x39.v
rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_256x34.v
rtl/models/fakeram7_64x21.v
rtl/models/fakeram7_64x25.v
rtl/models/fakeram7_64x256.v
rtl/models/fakeram7_64x28.v
rtl/models/fakeram_256x128.v
rtl/models/fakeram_256x64.v
rtl/models/fakeram_32x46.v
rtl/models/fakeram_512x8.v
rtl/models/fakeram_64x20.v
rtl/models/fakeram_64x22.v
rtl/models/fakeregfile_128x64.v
rtl/models/fakeregfile_32x46.v
rtl/models/fakeregfile_64x64.v
