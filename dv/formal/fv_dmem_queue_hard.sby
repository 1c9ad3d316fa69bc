[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -GDEPTH=64 -GPICK_BITS=7 -DFORMAL -DCL_NO_ASSERT -I. cl_ram_1r1w.sv cl_dmem_queue.sv fv_reset.sv fv_dmem_queue.sv --top fv_dmem_queue
prep -top fv_dmem_queue

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/common/cl_ram_1r1w.sv
../../rtl/dmem/cl_dmem_queue.sv
fv_reset.sv
fv_dmem_queue.sv
