`verilator_config
// Lint waivers for the cl_sched testbench only; the RTL keeps the full -Wall set

// The bench keeps its bookkeeping in blocking assignments
lint_off -rule BLKSEQ -file "*dv/tb/sched/*"

// Helpers take int arguments and use the low bits
lint_off -rule WIDTHEXPAND -file "*dv/tb/sched/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/sched/*"

// Outputs the tests do not look at
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/sched/*"

// The reset is driven by the main sequence and sampled by the assertions
lint_off -rule SYNCASYNCNET -file "*dv/tb/sched/cl_tb_sched.sv"

// A unit build uses part of the shared packages, and the generated code
// package is named after its circulant size
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*cl_code_pkg_z*"
lint_off -rule DECLFILENAME -file "*cl_code_pkg_z*"
