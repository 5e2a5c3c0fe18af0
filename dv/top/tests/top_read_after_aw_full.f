-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_read_after_aw_full.txt
