-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_one_page.txt
+qactive_wake_check
