-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dr33_init_refuse.txt
