-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_start_front_read.txt
