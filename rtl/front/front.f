rtl/front/ume_tracker_pkg.sv
rtl/front/ume_front_pkg.sv
rtl/front/ume_front_fifo.sv
rtl/front/ume_front_rsp.sv
rtl/front/ume_front_init_mark.sv
rtl/front/ume_front_end.sv
rtl/front/ume_tracker_age.sv
rtl/front/ume_tracker_pick.sv
rtl/front/ume_tracker_issue.sv
rtl/front/ume_tracker_pads.sv
rtl/front/ume_tracker_mac.sv
rtl/front/ume_tracker_rsp.sv
rtl/front/ume_tracker_errors.sv
rtl/front/ume_tracker_stage.sv
rtl/front/ume_tracker_buffers.sv
rtl/front/ume_tracker_reads.sv
rtl/front/ume_tracker_writes.sv
rtl/front/ume_tracker_ctr.sv
rtl/front/ume_tracker.sv
