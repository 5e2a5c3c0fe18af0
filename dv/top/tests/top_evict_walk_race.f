-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_evict_walk_race.txt
