rtl/pkg/hf_pkg.sv
rtl/crypto/hf_aes_pkg.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
rtl/subch/hf_key_store.sv
rtl/core/hf_key_mgr.sv
