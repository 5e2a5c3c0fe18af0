-f rtl/base.f
-f rtl/front/front.f
dv/unit/tracker/tb_tracker_errors.sv
