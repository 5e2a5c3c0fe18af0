-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_busy_edge.txt
+qactive_wake_check
