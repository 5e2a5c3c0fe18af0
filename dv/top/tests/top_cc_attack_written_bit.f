-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_cc_attack_written_bit.txt
