[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top hf_fv_tracker hf_pkg.sv hf_ffs.sv hf_rr_arb.sv hf_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_128x64.sv fakeram7_2048x39.sv hf_trk_wbuf.sv hf_trk_snap.sv hf_tracker.sv hf_fv_tracker.sv
prep -top hf_fv_tracker

[files]
rtl/pkg/hf_pkg.sv
rtl/prim/hf_ffs.sv
rtl/prim/hf_rr_arb.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
rtl/prim/macros/fakeram7_64x256.sv
rtl/prim/macros/fakeram7_256x256.sv
rtl/prim/macros/fakeram7_256x32.sv
rtl/prim/macros/fakeram7_128x64.sv
rtl/prim/macros/fakeram7_2048x39.sv
rtl/core/hf_trk_wbuf.sv
rtl/core/hf_trk_snap.sv
rtl/core/hf_tracker.sv
dv/formal/tracker/hf_fv_tracker.sv
