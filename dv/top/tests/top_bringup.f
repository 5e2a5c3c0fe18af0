-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_bringup.txt
+qactive_wake_check
