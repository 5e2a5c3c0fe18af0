-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overflow_three_pages.txt
+qactive_wake_check
