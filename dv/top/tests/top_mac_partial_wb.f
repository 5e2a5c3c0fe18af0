-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_mac_partial_wb.txt
+qactive_wake_check
