-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_held_in_front.txt
+qactive_wake_check
