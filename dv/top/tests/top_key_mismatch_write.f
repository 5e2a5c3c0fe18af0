-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_key_mismatch_write.txt
