`verilator_config
// Project-wide Verilator waivers, each with its reason.
// The package holds the whole register map and build constants; later units and the testbench use the rest.
lint_off -rule UNUSEDPARAM -file "*trl_pkg.sv"
// Read only by the bound checkers of dv/sva: the single-copy reset of these three units (their
// state is triplicated) and the row tag of the context stream (the lanes decode rows from the phase).
lint_off -rule UNUSEDSIGNAL -file "*trl_ctx_scrub.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*trl_ctx_clear.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*trl_pack_alloc.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*trl_ctx_stream_if.sv" -match "*'row'*"
// The packer's frame valid, read by trl_pack_alloc's bound checker only (D and s take copies of it).
lint_off -rule UNUSEDSIGNAL -file "*trl_pack_alloc.sv" -match "*'valid_i'*"
