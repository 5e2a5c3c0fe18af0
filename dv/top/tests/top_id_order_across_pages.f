-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_id_order_across_pages.txt
