`verilator_config

// every build uses only part of the shared package
lint_off -rule UNUSEDPARAM -file "*/pkg/cph_pkg.sv"

// the anti-jam package also names stage lags, fraction widths and register strides that only the
// documents and the testbench use
lint_off -rule UNUSEDPARAM -file "*/aj/cph_aj_pkg.sv"

// the synchronizer chain is both the flop it drives and the reset of the block
lint_off -rule SYNCASYNCNET -file "*/common/cph_rst_sync.sv"

// assertions use the block reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
