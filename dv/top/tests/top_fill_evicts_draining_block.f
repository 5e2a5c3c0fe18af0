-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_fill_evicts_draining_block.txt
