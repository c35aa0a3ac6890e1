+define+DMSN_BUILD_LARGE
-F dmsn_rtl.f
dmsn_top_large.sv
