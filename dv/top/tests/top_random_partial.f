-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_random_partial.txt
+qactive_wake_check
