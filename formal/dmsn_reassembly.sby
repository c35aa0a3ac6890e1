# ============================================================================
# dmsn_reassembly.sby : reassembly buffer ownership, order and reserve
# ============================================================================

[tasks]
ownership bounded
counts bounded
order bounded
reserve bounded
reach cover

[options]
timeout 1200
bounded: mode bmc
ownership: depth 24
counts: depth 24
order: depth 22
reserve: depth 30
cover: mode cover
cover: depth 48

# Traces are written by simulating the witness, because asking the solver
# for the RAM contents of a long trace takes minutes. The cover task keeps
# only its witness files, since its nine simulations would double its time.
bounded: vcd_sim on
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_reassembly_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_reassembly_free_list.sv dmsn_reassembly_reader.sv dmsn_reassembly.sv dmsn_reassembly_formal.sv dmsn_reassembly_harness.sv
prep -top dmsn_reassembly_harness -flatten

# No property reads released payload, so the line buffer is cut free
cutpoint c:*u_line_buffer*

# One property group per task, each at the depth its run time allows
ownership: delete c:u_formal.reassembly_* c:u_formal.reassembly_*_take c:u_formal.reassembly_*_give %u c:u_formal.reassembly_*_exclusive %u %d
counts: delete c:u_formal.reassembly_* c:u_formal.reassembly_*_count %d
order: delete c:u_formal.reassembly_* c:u_formal.reassembly_segment_order c:u_formal.reassembly_release_once %u %d
reserve: delete c:u_formal.reassembly_* c:u_formal.reassembly_release_owner c:u_formal.reassembly_join_room %u %d
~cover: chformal -cover -remove
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/dmsn_hash_pkg.sv
../rtl/common/dmsn_fifo.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/front/dmsn_reassembly_free_list.sv
../rtl/front/dmsn_reassembly_reader.sv
../rtl/front/dmsn_reassembly.sv
dmsn_reassembly_formal.sv
dmsn_reassembly_harness.sv
