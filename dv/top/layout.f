-F ../../rtl/dmsn_layout.f
-F ../../rtl/checkers/dmsn_checkers.f
