-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_read_copy_behind_writes.txt
