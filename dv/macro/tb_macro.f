// The RAM wrappers take the macros only with both defines
+define+OUS_MACROS
+define+SYNTHESIS
dv/macro/fakeregfile_64x64.v
dv/macro/fakeram7_256x32.v
dv/macro/ous_macro_map.sv
-f dv/tb/tb.f
