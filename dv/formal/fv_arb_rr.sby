[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_arb_rr.sv fv_reset.sv fv_arb_rr.sv --top fv_arb_rr
prep -top fv_arb_rr

[files]
../../rtl/common/cl_assert.svh
../../rtl/common/cl_arb_rr.sv
fv_reset.sv
fv_arb_rr.sv
