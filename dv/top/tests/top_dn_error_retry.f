-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dn_error_retry.txt
+qactive_wake_check
