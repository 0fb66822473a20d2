[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -DFORMAL -DSYNTHESIS -I include -G Depth=1 --top ksc_fifo_formal ksc_fifo.sv ksc_fifo_formal.sv
depth3: read_slang -DFORMAL -DSYNTHESIS -I include -G Depth=3 --top ksc_fifo_formal ksc_fifo.sv ksc_fifo_formal.sv
depth4: read_slang -DFORMAL -DSYNTHESIS -I include -G Depth=4 --top ksc_fifo_formal ksc_fifo.sv ksc_fifo_formal.sv
prep -top ksc_fifo_formal

[files]
include/ksc_assert.svh ../../rtl/include/ksc_assert.svh
../../rtl/common/ksc_fifo.sv
ksc_fifo_formal.sv
