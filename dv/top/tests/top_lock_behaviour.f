-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_lock_behaviour.txt
+qactive_wake_check
