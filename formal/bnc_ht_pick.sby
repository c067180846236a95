[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DFORMAL bnc_ffs.sv bnc_ht_pick_launch.sv bnc_ht_pick_formal.sv --top bnc_ht_pick_formal
prep -top bnc_ht_pick_formal

[files]
../rtl/common/bnc_ffs.sv
../rtl/ht/bnc_ht_pick_launch.sv
bnc_ht_pick_formal.sv
