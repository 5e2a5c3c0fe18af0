-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dr30_read_behind_held.txt
