-f dv/top/tb_top.f
+define+UME_TB_GATE_PATHS
+channels=1
+granule=1
+scenario=dv/tests/cases/top_tc_idle_gating_one.txt
+qactive_wake_check
