-f dv/unit/tracker/tb_tracker.f
+channels=2
+granule=0
+test=worse_beat
