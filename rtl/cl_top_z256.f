rtl/pkg/cl_code_pkg_z256.sv
-f rtl/cl_top_common.f
