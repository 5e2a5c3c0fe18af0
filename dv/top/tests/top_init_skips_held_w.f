-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_skips_held_w.txt
+qactive_wake_check
