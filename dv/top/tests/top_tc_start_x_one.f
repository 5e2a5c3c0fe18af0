-f dv/top/tb_top.f
+channels=1
+granule=1
+scenario=dv/tests/cases/top_tc_start_x_one.txt
