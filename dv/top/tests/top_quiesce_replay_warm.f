-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_quiesce_replay_warm.txt
+qactive_wake_check
