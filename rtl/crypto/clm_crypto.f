clm_crypto_pkg.sv
clm_crypto_sbox.sv
clm_crypto_aes.sv
clm_crypto_ghash.sv
clm_crypto_front.sv
clm_crypto_ctr.sv
clm_crypto_mac.sv
clm_crypto_out.sv
clm_crypto_engine.sv
clm_crypto_keys.sv
clm_crypto.sv
