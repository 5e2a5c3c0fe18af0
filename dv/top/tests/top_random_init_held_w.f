-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_random_init_held_w.txt
