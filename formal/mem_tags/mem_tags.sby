[tasks]
owner pipe
counts pipe small
bmc pipe
credit pipe
owner2 pipe two
counts2 pipe small two
credit2 pipe two

[options]
owner: mode prove
owner: depth 2
counts: mode prove
counts: depth 2
bmc: mode bmc
bmc: depth 16
credit: mode prove
credit: depth 2
owner2: mode prove
owner2: depth 2
counts2: mode prove
counts2: depth 2
credit2: mode prove
credit2: depth 2

[engines]
smtbmc yices

[script]
owner: read_slang -DFORMAL -DKSC_FORMAL_OWNERSHIP -DSYNTHESIS -I include --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_tags_props.sv ksc_mem_tags_bind.sv ksc_mem_tags_formal.sv
bmc: read_slang -DFORMAL -DSYNTHESIS -I include --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_tags_props.sv ksc_mem_tags_bind.sv ksc_mem_tags_formal.sv
credit: read_slang -DFORMAL -DKSC_FORMAL_CREDIT -DSYNTHESIS -I include --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_credit_props.sv ksc_mem_credit_bind.sv ksc_mem_tags_formal.sv
counts: read_slang -DFORMAL -DSYNTHESIS -I include -G Tags=8 --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_tags_props.sv ksc_mem_tags_bind.sv ksc_mem_tags_formal.sv
owner2: read_slang -DFORMAL -DKSC_FORMAL_OWNERSHIP -DSYNTHESIS -I include -G SubCores=2 --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_tags_props.sv ksc_mem_tags_bind2.sv ksc_mem_tags_formal.sv
counts2: read_slang -DFORMAL -DSYNTHESIS -I include -G Tags=8 -G SubCores=2 --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_tags_props.sv ksc_mem_tags_bind2.sv ksc_mem_tags_formal.sv
credit2: read_slang -DFORMAL -DKSC_FORMAL_CREDIT -DSYNTHESIS -I include -G SubCores=2 --top ksc_mem_tags_formal ksc_isa_pkg.sv ksc_pkg.sv ksc_age_matrix.sv ksc_ram_1r1w.sv fakeregfile_128x64.sv ksc_mem_first.sv ksc_mem_tracker.sv ksc_mem_queue.sv ksc_mem_coalescer.sv ksc_mem_table.sv ksc_mem_ldbuf.sv ksc_mem_pipe.sv ksc_mem_credit_props.sv ksc_mem_credit_bind2.sv ksc_mem_tags_formal.sv
# The steps of prep without its check, because each check of this model takes one to two minutes and
# the model is checked once more before the proof
pipe: hierarchy -check -top ksc_mem_tags_formal
pipe: proc
pipe: future
pipe: flatten
pipe: opt_expr -keepdc
pipe: opt_clean
pipe: opt -noff -keepdc
pipe: wreduce -keepdc
pipe: opt_clean
pipe: memory_collect
pipe: opt -noff -keepdc -fast
pipe: cutpoint w:u_mem.u_coalescer.ctx_lanes w:u_mem.u_coalescer.gen_misaligned
# Drive the instruction into the coalescer freely, which removes the queues, the trackers and the
# address and store data of the contexts from the small model
small: cutpoint w:u_mem.inst w:u_mem.inst_valid w:u_mem.inst_entry w:u_mem.inst_subcore w:u_mem.ctx_free
small: cutpoint w:u_mem.u_coalescer.addr_q w:u_mem.u_coalescer.data_q
# Split wide registers so that the bits no property reads are removed
pipe: splitcells
pipe: opt_clean -purge

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/pkg/ksc_isa_pkg.sv
../../rtl/pkg/ksc_pkg.sv
../../rtl/common/ksc_age_matrix.sv
../../rtl/common/ksc_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/mem/ksc_mem_first.sv
../../rtl/mem/ksc_mem_tracker.sv
../../rtl/mem/ksc_mem_queue.sv
../../rtl/mem/ksc_mem_coalescer.sv
../../rtl/mem/ksc_mem_table.sv
../../rtl/mem/ksc_mem_ldbuf.sv
../../rtl/mem/ksc_mem_pipe.sv
ksc_mem_tags_props.sv
ksc_mem_tags_bind.sv
ksc_mem_tags_bind2.sv
ksc_mem_credit_props.sv
ksc_mem_credit_bind.sv
ksc_mem_credit_bind2.sv
ksc_mem_tags_formal.sv
