-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_rd_full_held.txt
+qactive_wake_check
