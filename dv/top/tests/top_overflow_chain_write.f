-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_overflow_chain_write.txt
+qactive_wake_check
