+define+DMSN_BUILD_SMALL
-F dmsn_rtl.f
dmsn_top_small.sv
