-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_replay_subtree_delayed.txt
