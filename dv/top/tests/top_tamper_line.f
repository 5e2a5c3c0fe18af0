-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_tamper_line.txt
+qactive_wake_check
