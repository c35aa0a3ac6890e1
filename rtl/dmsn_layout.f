+define+DMSN_BUILD_LAYOUT
-F dmsn_rtl.f
dmsn_top_layout.sv
