`verilator_config
// the shared package declares every named width; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/common/cbm_pkg.sv"
// the transmitter's latencies are named for the testbenches
lint_off -rule UNUSEDPARAM -file "*/tx/cbm_tx_pkg.sv"
// assertions use the reset in disable iff, which is not a synchronous use in logic
lint_off -rule SYNCASYNCNET
