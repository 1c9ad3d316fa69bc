`verilator_config
// Lint waivers for the cl_vref testbench only; the RTL keeps the full -Wall set

// The players keep their bookkeeping in blocking assignments
lint_off -rule BLKSEQ -file "*dv/tb/vref/*"

// Helpers take int arguments and use the low bits
lint_off -rule WIDTHEXPAND -file "*dv/tb/vref/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/vref/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/vref/*"

// The reset is driven by the main sequence and sampled by the assertions
lint_off -rule SYNCASYNCNET -file "*dv/tb/vref/cl_tb_vref.sv"

// A unit build uses part of the shared packages, and the generated code
// package is named after its circulant size
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*cl_code_pkg_z*"
lint_off -rule DECLFILENAME -file "*cl_code_pkg_z*"
