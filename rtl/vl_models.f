rtl/models/fakeram7_256x32.v
rtl/models/fakeregfile_128x64.v
