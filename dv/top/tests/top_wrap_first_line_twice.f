-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_wrap_first_line_twice.txt
