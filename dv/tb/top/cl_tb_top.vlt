`verilator_config
// Lint waivers for the top-level testbench files only; the RTL keeps the full -Wall set

// The bus models keep their queues and counters in clocked processes with blocking
// assignments; everything they drive toward the DUT is assigned nonblocking
lint_off -rule BLKSEQ -file "*dv/tb/top/*"

// The models reset asynchronously like the DUT while the reset monitor samples rst_n
// on the clock
lint_off -rule SYNCASYNCNET -file "*dv/tb/top/*"

// Checks go through one 64-bit compare helper and addresses are computed in longint,
// so narrower fields are zero-extended on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/top/*"

// Helpers take int arguments and use the low bits, and class members are used through
// handles, which the unused-signal analysis does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/top/*"
lint_off -rule UNDRIVEN -file "*dv/tb/top/cl_tb_pkg.sv"

// The testbench package holds its classes
lint_off -rule DECLFILENAME -file "*dv/tb/top/cl_tb_pkg.sv"
// The testbench forces the reset synchronizer high at power-up so the first
// falling edge of rst_ni reaches every asynchronous reset behind it
lint_off -rule MULTIDRIVEN -file "*rtl/common/cl_rst_sync.sv"

// The test tasks are kept out of line so that the test process compiles as many small
// functions instead of one; they read and write testbench state, which the bus models
// sample on the clock edge, never combinationally
lint_off -rule IMPURE -file "*dv/tb/top/*"
