-f dv/top/tb_top.f
+scenario=dv/tests/cases/top_reenc_tag.txt
+qactive_wake_check
