dv/common/ume_tb_crypto_pkg.sv
dv/unit/common/tb_standin_pkg.sv
dv/unit/common/tb_aes_standin.sv
dv/unit/common/tb_ghash_standin.sv
