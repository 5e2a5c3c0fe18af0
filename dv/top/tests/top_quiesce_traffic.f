-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_quiesce_traffic.txt
+qactive_wake_check
