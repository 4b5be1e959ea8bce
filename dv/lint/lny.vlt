`verilator_config

// Shared package
// The package serves every unit, so a single top leaves most of its
// constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/lny_pkg.sv"
// Its helpers take whole types and decode only some fields (kind_class
// reads the class bit of the kind, unpack_head the low bits of the data).
lint_off -rule UNUSEDSIGNAL -file "*rtl/lny_pkg.sv" -match "*function variable*"

// Assertions
// The linter counts disable iff (!rst_ni) in a concurrent assertion as
// a synchronous use of the asynchronous reset. Assertions are not built, and
// the synthesis elaboration check still sees every register's reset.
lint_off -rule SYNCASYNCNET

// Open outputs
// An output left open is deliberate: it feeds a unit not built yet.
lint_off -rule PINCONNECTEMPTY

// Link wire remap
// The remap, unmap and training-replication functions are unrolled into
// fixed wiring, and the linter then reports the loops as unused.
lint_off -rule UNUSEDLOOP -file "*rtl/lny_link_pkg.sv"

// Link package
// Like the shared package, it serves several link modules, so a top that
// holds no link leaves its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/lny_link_pkg.sv"
