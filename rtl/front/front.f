rtl/front/ume_front_fifo.sv
rtl/front/ume_front_end.sv
rtl/front/ume_tracker_age.sv
rtl/front/ume_tracker_buffers.sv
rtl/front/ume_tracker_reads.sv
rtl/front/ume_tracker_writes.sv
rtl/front/ume_tracker_ctr.sv
rtl/front/ume_tracker.sv
