-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_ctr_waiters_drain_back_to_back.txt
