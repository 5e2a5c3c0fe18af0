-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_unconfigured_passthrough.txt
