-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_reload_region_write.txt
+qactive_wake_check
