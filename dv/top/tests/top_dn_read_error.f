-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dn_read_error.txt
+qactive_wake_check
