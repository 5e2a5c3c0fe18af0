-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_wdata_held_other_page.txt
+qactive_wake_check
