-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_key_reload_owner.txt
+qactive_wake_check
