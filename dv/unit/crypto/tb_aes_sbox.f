-f rtl/base.f
-f rtl/models.f
-f rtl/crypto/crypto.f
dv/unit/crypto/tb_aes_sbox.sv
