[tasks]
depth1 prove
depth2 prove
depth3 prove
depth4 prove
depth5 prove
depth8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
depth1: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=1
depth2: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=2
depth3: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=3
depth4: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=4
depth5: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=5
depth8: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=8
cover: read_slang -DFORMAL bnc_fifo.sv bnc_fifo_formal.sv --top bnc_fifo_formal -G DEPTH=3
prep -top bnc_fifo_formal

[files]
../rtl/common/bnc_fifo.sv
bnc_fifo_formal.sv
