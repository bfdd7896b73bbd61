// Simulation sources of the translation unit: macro models, then the design
models/fakeregfile_64x64.sv
models/fakeregfile_128x64.sv
-F tkv_xlate_rtl.f
