dv/common/ume_tb_crypto_pkg.sv
dv/unit/common/tb_crypto_model.sv
