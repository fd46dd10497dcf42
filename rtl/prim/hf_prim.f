rtl/prim/hf_gf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/prim/hf_fifo.sv
rtl/prim/hf_rr_arb.sv
rtl/prim/hf_wrr_arb.sv
rtl/prim/hf_ram_1p.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeram7_256x256.sv
rtl/prim/macros/fakeram7_64x256.sv
rtl/prim/macros/fakeram7_256x32.sv
rtl/prim/macros/fakeram7_128x64.sv
rtl/prim/macros/fakeram7_2048x39.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
