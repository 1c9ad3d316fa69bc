[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_fifo.sv fv_dmem_queue_free.sv cl_dmem_dispatch.sv fv_reset.sv fv_dmem_dispatch.sv --top fv_dmem_dispatch
setundef -undriven -anyseq
prep -top fv_dmem_dispatch

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/common/cl_fifo.sv
fv_dmem_queue_free.sv
../../rtl/dmem/cl_dmem_dispatch.sv
fv_reset.sv
fv_dmem_dispatch.sv
