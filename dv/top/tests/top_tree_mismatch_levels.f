-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_tree_mismatch_levels.txt
