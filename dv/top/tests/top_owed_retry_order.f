-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_owed_retry_order.txt
+qactive_wake_check
