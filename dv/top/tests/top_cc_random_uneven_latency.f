-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_cc_random_uneven_latency.txt
