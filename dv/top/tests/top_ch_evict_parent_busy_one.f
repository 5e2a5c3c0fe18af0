-f dv/top/tb_top.f
+channels=1
+granule=1
+scenario=dv/tests/cases/top_ch_evict_parent_busy_one.txt
