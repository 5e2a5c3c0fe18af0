-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_refused_held.txt
+qactive_wake_check
