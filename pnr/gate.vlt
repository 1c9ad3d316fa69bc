`verilator_config
// The platform's cell models and the netlists written by the flow are not
// held to the project's lint rules
lint_off -file "*/platforms/asap7/verilog/*"
lint_off -file "*/results/asap7/*"
// A unit's RTL submodules are still in the file list, unused
lint_off -rule MULTITOP
