-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_lock_ctr_in_flight.txt
