-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_twice.txt
+qactive_wake_check
