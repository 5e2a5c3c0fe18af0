-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dn_fatal_three.txt
+qactive_wake_check
