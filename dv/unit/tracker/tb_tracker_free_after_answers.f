-f dv/unit/tracker/tb_tracker.f
+test=free_after_answers
