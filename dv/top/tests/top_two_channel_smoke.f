-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_two_channel_smoke.txt
+channels=2
+granule=1
