-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_partial_tree_fail.txt
+qactive_wake_check
