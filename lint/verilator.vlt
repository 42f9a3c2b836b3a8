`verilator_config

// Package parameters
// The package holds the widths and codes of every unit, and some codes
// (MODE_BARE, AXI_RESP_OKAY) are named for the reader only.
lint_off -rule UNUSEDPARAM -file "*rtl/cpt_pkg.sv"

// Permission checks
// The check functions take the whole permission field and the whole request.
// The global bit and the request's address and tag have no part in a
// permission check.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpt_pkg.sv" -match "*function variable are not used: 'perm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpt_pkg.sv" -match "*function variable are not used: 'req'*"

// Reset synchronizer
// Its shift register feeds its own next stage and, from the last stage, the
// asynchronous resets of the design. Verilator takes the vector as one net.
lint_off -rule SYNCASYNCNET -file "*rtl/cpt_reset_sync.sv"

// The fill-race checker shares the walker checker's ghost of attempts live at
// a bump, and reads only its queued-fill flag
lint_off -rule PINCONNECTEMPTY -file "*rtl/checkers/cpt_fill_race_checker.sv" -match "*'attempt_old'*"

// Checker-only flags that hold off the checks until the first reset (TLB) or
// the first clock edge (controller). They are never synthesized, so a
// declaration initializer is what we want.
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*reset_seen*"
lint_off -rule PROCASSINIT -file "*rtl/persist/checkers/*" -match "*first_edge_seen*"

// Retired sequence number in the register block
// The ring node retires in order, so the registers keep only a count and
// index the failure map with the low bits. The full number stays on the port
// for the ring node checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cpt_regs.sv" -match "*: 'ring_regs_retire_seq'*"

// Persist-ordering controller package
// It holds the widths and codes of every persist unit, and some (the queue
// size, the ID count) are named for the reader and the checkers only.
lint_off -rule UNUSEDPARAM -file "*rtl/persist/cpt_persist_pkg.sv"
