-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_walk_slow_writes.txt
+qactive_wake_check
