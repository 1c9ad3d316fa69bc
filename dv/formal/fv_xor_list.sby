[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_job_pkg.sv cl_fifo.sv cl_xor_list.sv fv_reset.sv fv_xor_list.sv --top fv_xor_list
prep -top fv_xor_list

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/pkg/cl_job_pkg.sv
../../rtl/common/cl_fifo.sv
../../rtl/xor/cl_xor_list.sv
fv_reset.sv
fv_xor_list.sv
