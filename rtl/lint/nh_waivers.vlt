// Lint waivers for the shipped build, each with its reason
`verilator_config

// nh_defs.vh is included in every module and each module uses only part of it.
// A -file waiver alone covers only the first inclusion, so it also matches on the text.
lint_off -rule UNUSEDPARAM -file "*nh_defs.vh" -match "*"

// A RAM narrower than its macros leaves the upper read columns open.
lint_off -rule UNUSEDSIGNAL -file "*common/nh_ram_sp.v" -match "*rdata_pad*"
lint_off -rule UNUSEDSIGNAL -file "*common/nh_ram_1r1w.v" -match "*rdata_pad*"

// The bound checkers disable on the unit's reset, which reads the asynchronous reset as data.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// A unit's checkers share one file named after the unit.
lint_off -rule DECLFILENAME -file "*sva/nh_*_sva.sv"

// The synchronizer keeps both stages in one vector, and only the last stage resets the core.
lint_off -rule SYNCASYNCNET -file "*common/nh_rst_sync.v" -match "*sync_q*"

// Each checker's start flag begins at 0 in simulation and is set by the unit's first reset, so that no
// check reads the flops' random start-up state. The checkers are never synthesized.
lint_off -rule PROCASSINIT -file "*sva/nh_*_sva.sv" -match "*armed_q*"

// A zero message row at ZMAX=256 is 10,240 bits, wider than Verilator's replication limit.
lint_off -rule WIDTHCONCAT -file "*dc/nh_dc_msg.v" -match "*MSGS_W*"
