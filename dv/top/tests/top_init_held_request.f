-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_held_request.txt
+qactive_wake_check
