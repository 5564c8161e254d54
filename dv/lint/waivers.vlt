`verilator_config
// Package constants serve some builds and not others
lint_off -rule UNUSEDPARAM -file "*/msf_pkg.sv"
// The reset synchronizer samples the asynchronous reset on purpose
lint_off -rule SYNCASYNCNET -file "*/msf_rst_sync.sv"
