dv/macros/fakeram7_256x32.v
dv/macros/fakeram_512x8.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
