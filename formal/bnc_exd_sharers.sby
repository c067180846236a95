[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL bnc_pkg.sv bnc_exd_sharers.sv bnc_exd_sharers_formal.sv --top bnc_exd_sharers_formal
prep -top bnc_exd_sharers_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/exd/bnc_exd_sharers.sv
bnc_exd_sharers_formal.sv
