-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_cold_reset_traffic.txt
+qactive_wake_check
