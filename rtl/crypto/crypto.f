rtl/pkg/hf_pkg.sv
rtl/crypto/hf_aes_pkg.sv
rtl/crypto/hf_aes_enc_stage.sv
rtl/crypto/hf_aes_dec_stage.sv
rtl/crypto/hf_aes_enc.sv
rtl/crypto/hf_aes_dec.sv
rtl/prim/hf_ram_1r1w.sv
rtl/prim/macros/fakeregfile_128x64.sv
rtl/prim/macros/fakeregfile_64x64.sv
rtl/subch/hf_xts_tweak.sv
rtl/subch/hf_xts_enc.sv
