-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_node_refetch_wait.txt
