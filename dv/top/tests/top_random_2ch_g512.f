-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_random.txt
+channels=2
+granule=2
