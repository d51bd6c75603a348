-F gcr.f
macros/fakeram7_128x64.v
macros/fakeram7_2048x39.v
macros/fakeram7_256x256.v
macros/fakeram7_256x32.v
macros/fakeram7_256x34.v
macros/fakeram7_64x21.v
macros/fakeram7_64x25.v
macros/fakeram7_64x256.v
macros/fakeram7_64x28.v
macros/fakeram_32x46.v
