-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dr29_overflow_behind_held.txt
