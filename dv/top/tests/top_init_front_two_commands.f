-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_init_front_two_commands.txt
+qactive_wake_check
