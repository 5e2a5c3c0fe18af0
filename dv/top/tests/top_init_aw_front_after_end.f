-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_aw_front_after_end.txt
+qactive_wake_check
