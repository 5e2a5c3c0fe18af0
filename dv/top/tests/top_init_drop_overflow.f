-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_drop_overflow.txt
