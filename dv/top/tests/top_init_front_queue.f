-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_front_queue.txt
+qactive_wake_check
