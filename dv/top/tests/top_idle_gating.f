-f dv/top/tb_top.f
+define+UME_TB_GATE_PATHS
+scenario=dv/tests/cases/top_idle_gating.txt
+qactive_wake_check
