-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_window_end.txt
+qactive_wake_check
