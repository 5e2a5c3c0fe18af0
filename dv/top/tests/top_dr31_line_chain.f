-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dr31_line_chain.txt
