-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_dma_read_then_write.txt
