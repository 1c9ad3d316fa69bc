[options]
mode prove
depth 14
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_ldpc_pkg.sv cl_ldpc_issue.sv cl_ldpc_rows.sv cl_ldpc_ctrl.sv fv_reset.sv fv_ldpc_ctrl.sv --top fv_ldpc_ctrl
prep -top fv_ldpc_ctrl

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/pkg/cl_ldpc_pkg.sv
../../rtl/ldpc/cl_ldpc_issue.sv
../../rtl/ldpc/cl_ldpc_rows.sv
../../rtl/ldpc/cl_ldpc_ctrl.sv
fv_reset.sv
fv_ldpc_ctrl.sv
