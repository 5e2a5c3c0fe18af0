-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overflow_reads_in_flight.txt
+qactive_wake_check
