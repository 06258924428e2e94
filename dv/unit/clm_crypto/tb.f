rtl/pkg/clm_pkg.sv
-F rtl/lib/lib.f
-F rtl/crypto/clm_crypto.f
dv/chk/clm_crypto_chk.sv
dv/chk/clm_crypto_aes_chk.sv
dv/chk/clm_crypto_ghash_chk.sv
dv/chk/clm_crypto_front_chk.sv
dv/chk/clm_crypto_ctr_chk.sv
dv/chk/clm_crypto_out_chk.sv
dv/chk/clm_crypto_keys_chk.sv
dv/chk/clm_fifo_chk.sv
dv/chk/clm_skid_chk.sv
dv/chk/clm_ram_1r1w_chk.sv
dv/unit/clm_crypto/tb_clm_crypto.sv
