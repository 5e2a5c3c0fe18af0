-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_held_w_init_refuse.txt
+qactive_wake_check
