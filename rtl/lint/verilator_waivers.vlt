`verilator_config

// No unit of the shipped build reads four of the package constants (EcmpGroupIdxW,
// MaxBlockWords, GraceCycles, and StageRetire, which only the maintenance order checker reads).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/uaru_pkg.sv"

// The reset synchronizer is reset asynchronously by the raw reset and clocks a constant in,
// which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/uaru_sync.sv"
