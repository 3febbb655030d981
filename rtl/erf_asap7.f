// ASAP7 memory macro models, added to rtl/erf.f for simulation. Synthesis reads the macros' Liberty and LEF instead.
+define+ERF_ASAP7_MACROS
-v rtl/asap7/fakeram7_128x64.v
-v rtl/asap7/fakeram7_2048x39.v
-v rtl/asap7/fakeram7_256x256.v
-v rtl/asap7/fakeram7_256x32.v
-v rtl/asap7/fakeram7_256x34.v
-v rtl/asap7/fakeram7_64x21.v
-v rtl/asap7/fakeram7_64x25.v
-v rtl/asap7/fakeram7_64x256.v
-v rtl/asap7/fakeram7_64x28.v
-v rtl/asap7/fakeram_256x128.v
-v rtl/asap7/fakeram_256x64.v
-v rtl/asap7/fakeram_32x46.v
-v rtl/asap7/fakeram_512x8.v
-v rtl/asap7/fakeram_64x20.v
-v rtl/asap7/fakeram_64x22.v
-v rtl/asap7/fakeregfile_128x64.v
-v rtl/asap7/fakeregfile_32x46.v
-v rtl/asap7/fakeregfile_64x64.v
