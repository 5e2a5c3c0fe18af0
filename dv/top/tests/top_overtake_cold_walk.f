-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overtake_cold_walk.txt
