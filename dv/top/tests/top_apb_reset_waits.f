-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_apb_reset_waits.txt
