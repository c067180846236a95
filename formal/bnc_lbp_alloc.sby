[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_rr_arb.sv bnc_lbp_alloc.sv bnc_lbp_alloc_formal.sv --top bnc_lbp_alloc_formal
cover: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_rr_arb.sv bnc_lbp_alloc.sv bnc_lbp_alloc_formal.sv --top bnc_lbp_alloc_formal
prep -top bnc_lbp_alloc_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/common/bnc_ffs.sv
../rtl/common/bnc_rr_arb.sv
../rtl/lbp/bnc_lbp_alloc.sv
bnc_lbp_alloc_formal.sv
