-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_qactive_owed_work.txt
+qactive_wake_check
