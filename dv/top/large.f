-F ../../rtl/dmsn_large.f
-F ../../rtl/checkers/dmsn_checkers.f
