-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_partial_merge.txt
+qactive_wake_check
