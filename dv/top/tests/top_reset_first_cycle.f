-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_reset_first_cycle.txt
+qactive_wake_check
