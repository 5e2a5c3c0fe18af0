-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_other_page_overtakes.txt
