-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_ctr_update_meets_expected_in_flight.txt
