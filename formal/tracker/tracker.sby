[tasks]
order
data
live
reach
chain
chain_reach
merge
merge_reach
two

[options]
order: mode bmc
order: depth 17
data: mode bmc
data: depth 16
live: mode bmc
live: depth 36
reach: mode cover
reach: depth 16
chain: mode bmc
chain: depth 17
chain_reach: mode cover
chain_reach: depth 17
merge: mode bmc
merge: depth 20
merge_reach: mode cover
merge_reach: depth 20
two: mode bmc
two: depth 16

[engines]
order: abc bmc3
data: abc bmc3
live: abc bmc3
chain: abc bmc3
reach: smtbmc yices
chain_reach: smtbmc yices
merge: smtbmc yices
merge_reach: smtbmc yices
two: abc bmc3

[script]
order: read_slang --top tracker_formal -G DATA_CHECK=0 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
data: read_slang --top tracker_formal -G MAX_READS=3 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
live: read_slang --top tracker_formal -G DATA_CHECK=0 -G FAIR=1 -G TWO_IDS=0 -G MAX_READS=1 -G MAX_WRITES=1 -G AGE_LIMIT=32 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
reach: read_slang --top tracker_formal ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
chain: read_slang --top tracker_formal -G DATA_CHECK=0 -G CHAIN_CHECK=1 -G MAX_READS=3 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
chain_reach: read_slang --top tracker_formal -G DATA_CHECK=0 -G CHAIN_CHECK=1 -G MAX_READS=3 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
merge: read_slang --top tracker_formal -G DATA_CHECK=0 -G MERGE_CHECK=1 -G MAX_READS=0 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
merge_reach: read_slang --top tracker_formal -G DATA_CHECK=0 -G MERGE_CHECK=1 -G MAX_READS=0 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
two: read_slang --top tracker_formal -G TWO_CHANNELS=1 -G MAX_READS=3 -G MAX_WRITES=2 ume_pkg.sv ume_tracker_pkg.sv ume_ram_1r1w.sv ume_front_fifo.sv ume_tracker_age.sv ume_tracker_pick.sv ume_tracker_issue.sv ume_tracker_pads.sv ume_tracker_mac.sv ume_tracker_rsp.sv ume_tracker_errors.sv ume_tracker_stage.sv ume_tracker_buffers.sv ume_tracker_reads.sv ume_tracker_writes.sv ume_tracker_ctr.sv ume_tracker.sv fakeregfile_64x64.sv tracker_formal.sv
prep -top tracker_formal
memory_map
opt -fast

[files]
../../rtl/ume_pkg.sv
../../rtl/front/ume_tracker_pkg.sv
../../rtl/lib/ume_ram_1r1w.sv
../../rtl/front/ume_front_fifo.sv
../../rtl/front/ume_tracker_age.sv
../../rtl/front/ume_tracker_pick.sv
../../rtl/front/ume_tracker_issue.sv
../../rtl/front/ume_tracker_pads.sv
../../rtl/front/ume_tracker_mac.sv
../../rtl/front/ume_tracker_rsp.sv
../../rtl/front/ume_tracker_errors.sv
../../rtl/front/ume_tracker_stage.sv
../../rtl/front/ume_tracker_buffers.sv
../../rtl/front/ume_tracker_reads.sv
../../rtl/front/ume_tracker_writes.sv
../../rtl/front/ume_tracker_ctr.sv
../../rtl/front/ume_tracker.sv
../../rtl/models/fakeregfile_64x64.sv
tracker_formal.sv
