-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_wdata_held_overflow.txt
+qactive_wake_check
