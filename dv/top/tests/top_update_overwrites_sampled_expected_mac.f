-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_update_overwrites_sampled_expected_mac.txt
