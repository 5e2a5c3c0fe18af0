-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dr32_younger_read_copy.txt
