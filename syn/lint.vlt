// Lint waivers

`verilator_config

// Package constants are shared by every build, and a build may not use all of them
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

// The synchronizer's last stage is the asynchronous reset of the whole block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sdf_reset_sync.sv"
