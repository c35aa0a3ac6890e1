+define+DMSN_BUILD_LAYOUT
../../../rtl/dmsn_pkg.sv
../../../rtl/dmsn_hash_pkg.sv
../../../rtl/front/dmsn_hash.sv
../../../rtl/checkers/dmsn_hash_checker.sv
