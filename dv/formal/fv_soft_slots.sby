[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv fv_ram_ecc_free.sv cl_soft_slots.sv fv_reset.sv fv_soft_slots.sv --top fv_soft_slots
setundef -undriven -anyseq
prep -top fv_soft_slots

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
fv_ram_ecc_free.sv
../../rtl/soft/cl_soft_slots.sv
fv_reset.sv
fv_soft_slots.sv
