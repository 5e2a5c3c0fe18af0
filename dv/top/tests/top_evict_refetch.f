-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_evict_refetch.txt
+qactive_wake_check
