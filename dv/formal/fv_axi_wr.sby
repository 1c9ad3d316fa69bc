[options]
mode prove
depth 12
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL -DCL_NO_ASSERT -I. cl_code_pkg_z256.sv cl_pkg.sv cl_fifo.sv cl_ram_1r1w.sv cl_axi_split.sv cl_axi_front.sv cl_arb_rr.sv cl_axi_addr.sv cl_axi_request.sv cl_axi_wr_buffer.sv cl_axi_wr.sv fv_reset.sv fv_axi_wr.sv --top fv_axi_wr
prep -top fv_axi_wr

[files]
../../rtl/common/cl_assert.svh
fv_assert.svh
../../rtl/pkg/cl_code_pkg_z256.sv
../../rtl/pkg/cl_pkg.sv
../../rtl/common/cl_fifo.sv
../../rtl/common/cl_ram_1r1w.sv
../../rtl/axi/cl_axi_split.sv
../../rtl/axi/cl_axi_front.sv
../../rtl/common/cl_arb_rr.sv
../../rtl/axi/cl_axi_addr.sv
../../rtl/axi/cl_axi_request.sv
../../rtl/axi/cl_axi_wr_buffer.sv
../../rtl/axi/cl_axi_wr.sv
fv_reset.sv
fv_axi_wr.sv
