[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_axi_credit.sv fv_reset.sv fv_axi_credit.sv --top fv_axi_credit
prep -top fv_axi_credit

[files]
../../rtl/common/cl_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/axi/cl_axi_credit.sv
fv_reset.sv
fv_axi_credit.sv
