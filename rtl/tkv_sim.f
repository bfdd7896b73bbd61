// Simulation sources: behavioral models of the ASAP7 macros, then the design
models/fakeregfile_64x64.sv
models/fakeregfile_128x64.sv
-F tkv_rtl.f
