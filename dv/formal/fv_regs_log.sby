[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_reg_pkg.sv cl_ram_1r1w.sv cl_arb_rr.sv cl_regs_log.sv fv_reset.sv fv_regs_log.sv --top fv_regs_log
prep -top fv_regs_log

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/pkg/cl_reg_pkg.sv
../../rtl/common/cl_ram_1r1w.sv
../../rtl/common/cl_arb_rr.sv
../../rtl/regs/cl_regs_log.sv
fv_reset.sv
fv_regs_log.sv
