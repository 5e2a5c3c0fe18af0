-f dv/top/tb_top.f
+channels=2
+granule=1
+scenario=dv/tests/cases/top_ch_evict_parent_busy.txt
