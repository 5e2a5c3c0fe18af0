-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_held_w_young_read_copy.txt
+qactive_wake_check
