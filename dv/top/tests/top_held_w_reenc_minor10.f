-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_held_w_reenc_minor10.txt
+qactive_wake_check
