[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_reg_pkg.sv cl_sched_abort.sv fv_reset.sv fv_sched_age.sv --top fv_sched_age
prep -top fv_sched_age

[files]
../../rtl/common/cl_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/pkg/cl_reg_pkg.sv
../../rtl/sched/cl_sched_abort.sv
fv_reset.sv
fv_sched_age.sv
