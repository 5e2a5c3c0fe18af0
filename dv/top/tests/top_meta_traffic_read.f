-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_meta_traffic_read.txt
