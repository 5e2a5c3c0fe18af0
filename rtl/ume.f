-f rtl/base.f
-f rtl/dn/ume_dn.f
-f rtl/regs/ume_regs.f
-f rtl/init/ume_init.f
-f rtl/meta/meta.f
-f rtl/crypto/crypto.f
-f rtl/reenc/reenc.f
-f rtl/front/front.f
-f rtl/tree/tree.f
rtl/top/ume_cmd_once.sv
rtl/top/ume_activity.sv
rtl/top/ume_reenc_line.sv
rtl/top/ume_top_glue.sv
rtl/ume_top.sv
