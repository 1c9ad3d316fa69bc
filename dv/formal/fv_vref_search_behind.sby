[options]
mode bmc
depth 52
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -GBEHIND=1 -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_fifo.sv cl_valley_pkg.sv cl_vref_search.sv fv_reset.sv fv_vref_search.sv --top fv_vref_search
prep -top fv_vref_search

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/common/cl_fifo.sv
../../rtl/vref/cl_valley_pkg.sv
../../rtl/vref/cl_vref_search.sv
fv_reset.sv
fv_vref_search.sv
