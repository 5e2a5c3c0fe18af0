-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_mac_fill_error_write.txt
