-f dv/top/tb_top.f
+channels=2
+granule=0
+scenario=dv/tests/cases/top_tc_collide.txt
