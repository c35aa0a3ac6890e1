dmsn_pkg.sv
dmsn_hash_pkg.sv
-F common/dmsn_common.f
-F front/dmsn_ingress.f
-F front/dmsn_reassembly.f
-F front/dmsn_window.f
-F front/dmsn_hash.f
-F front/dmsn_bloom.f
-F front/dmsn_collector.f
-F back/dmsn_history.f
-F back/dmsn_tracker.f
-F back/dmsn_cache.f
-F back/dmsn_compare.f
-F back/dmsn_release.f
-F control/dmsn_command.f
-F control/dmsn_axi_read.f
-F control/dmsn_regs.f
dmsn_top.sv
