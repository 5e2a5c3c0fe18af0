-f dv/top/tb_top.f
+channels=2
+granule=2
+scenario=dv/tests/cases/top_tc_reenc_page.txt
+qactive_wake_check
