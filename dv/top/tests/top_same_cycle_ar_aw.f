-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_same_cycle_ar_aw.txt
