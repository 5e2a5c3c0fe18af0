rtl/crypto/ume_aes_pkg.sv
rtl/crypto/ume_aes_mix_pkg.sv
rtl/crypto/ume_aes_inverse.sv
rtl/crypto/ume_aes_sbox.sv
rtl/crypto/ume_aes_mix.sv
rtl/crypto/ume_aes_key_step.sv
rtl/crypto/ume_aes_round.sv
rtl/crypto/ume_crypto_out_buf.sv
rtl/crypto/ume_crypto_arb.sv
rtl/crypto/ume_aes_lane.sv
rtl/crypto/ume_aes_pool.sv
rtl/crypto/ume_gf128_mul.sv
rtl/crypto/ume_gf128_reduce.sv
rtl/crypto/ume_ghash.sv
rtl/crypto/ume_key_table.sv
