-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_write_latency.txt
