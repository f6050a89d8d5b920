`verilator_config

// The package holds constants for units that are not built yet (host table, ACL, counters,
// scrubber), so some stay unused in this build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/uaru_pkg.sv"

// The reset synchronizer is reset asynchronously by the raw reset and clocks a constant in,
// which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/uaru_sync.sv"
