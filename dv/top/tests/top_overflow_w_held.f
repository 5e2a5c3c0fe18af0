-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overflow_w_held.txt
+qactive_wake_check
