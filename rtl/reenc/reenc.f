rtl/reenc/ume_reenc_slot.sv
rtl/reenc/ume_reenc.sv
