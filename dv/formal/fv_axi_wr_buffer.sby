[options]
mode prove
depth 12
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_ram_1r1w.sv cl_axi_wr_buffer.sv fv_reset.sv fv_axi_wr_buffer.sv --top fv_axi_wr_buffer
prep -top fv_axi_wr_buffer

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/common/cl_ram_1r1w.sv
../../rtl/axi/cl_axi_wr_buffer.sv
fv_reset.sv
fv_axi_wr_buffer.sv
