-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_held_w_read_then_reenc.txt
+qactive_wake_check
