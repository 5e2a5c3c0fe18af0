-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overflow_stalled_counter.txt
+qactive_wake_check
