-F ../../rtl/dmsn_small.f
-F ../../rtl/checkers/dmsn_checkers.f
