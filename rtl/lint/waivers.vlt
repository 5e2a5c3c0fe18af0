`verilator_config
// Macro models are behavioural stand-ins and are not product RTL
lint_off -file "*rtl/models/*"
// The package holds constants for every unit, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ume_pkg.sv"
// The walker's tree-top read address comes from registered slot state only.
// The linter sees one combinational block that also reads the returned node,
// and the synthesis reader finds no loop there.
lint_off -rule UNOPTFLAT -file "*rtl/ume_top.sv" -match "*top_rd_*"
// The counter picker reads only the tag and status of an answer. Its own list
// of unused answer fields predates the old major, which the writes take.
lint_off -rule UNUSEDSIGNAL -file "*rtl/front/ume_tracker_ctr.sv" -match "*'i_rsp'*"
// The counter-line helpers take a whole line and read its page entries and
// extension, never the zero field above them
lint_off -rule UNUSEDSIGNAL -file "*rtl/ume_pkg.sv" -match "*'ctr'\[511:446\]*"
