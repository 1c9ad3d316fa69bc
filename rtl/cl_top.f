rtl/pkg/cl_code_pkg_z512.sv
-f rtl/cl_top_common.f
