+define+DMSN_BUILD_SMALL
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_fifo.sv
