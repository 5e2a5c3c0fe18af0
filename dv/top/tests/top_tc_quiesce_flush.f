-f dv/top/tb_top.f
+channels=2
+granule=1
+scenario=dv/tests/cases/top_tc_quiesce_flush.txt
+qactive_wake_check
