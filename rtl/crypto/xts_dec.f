rtl/pkg/hf_pkg.sv
rtl/crypto/hf_aes_pkg.sv
rtl/crypto/hf_aes_dec_stage.sv
rtl/crypto/hf_aes_dec.sv
rtl/subch/hf_xts_dec.sv
