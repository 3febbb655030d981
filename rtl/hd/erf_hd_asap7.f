// ASAP7 macro models that the hard decoder's RAM wrappers take at CIRC 64, added to rtl/hd/erf_hd.f for lint and
// simulation. Synthesis reads the macros' Liberty and LEF instead.
+define+ERF_ASAP7_MACROS
-v rtl/asap7/fakeregfile_128x64.v
-v rtl/asap7/fakeregfile_32x46.v
-v rtl/asap7/fakeregfile_64x64.v
