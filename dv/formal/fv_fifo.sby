[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_fifo.sv fv_reset.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../rtl/common/cl_assert.svh
../../rtl/common/cl_fifo.sv
fv_reset.sv
fv_fifo.sv
