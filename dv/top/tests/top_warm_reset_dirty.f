-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_warm_reset_dirty.txt
+qactive_wake_check
