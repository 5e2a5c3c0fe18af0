-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_cc_init_odd_window.txt
