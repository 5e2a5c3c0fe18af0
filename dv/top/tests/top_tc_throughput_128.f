-f dv/top/tb_top.f
+channels=2
+granule=0
+scenario=dv/tests/cases/top_tc_throughput_128.txt
