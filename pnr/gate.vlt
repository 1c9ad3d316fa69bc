`verilator_config
// The platform's cell models and the netlists written by the flow are not
// held to the project's lint rules
lint_off -rule SPECIFYIGN
lint_off -file "*/platforms/asap7/verilog/*"
lint_off -file "*/results/asap7/*"
// With a unit's RTL taken out, its package constants and submodules are unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule MULTITOP
// The platform's flop cells, all in one file like the file they replace
lint_off -rule DECLFILENAME -file "*gate_flops.sv"
// A unit library's wrapper updates every output from every input at once, so
// a path that leaves a unit and comes back through the top looks like a
// combinational loop, which Verilator settles by evaluating it again
lint_off -rule UNOPTFLAT
