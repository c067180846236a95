[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 1

[engines]
# Merge the nodes that the unit and the reference compute alike before PDR,
# which takes the proof from about a minute to a few seconds.
prove: abc fraig; pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL bnc_pkg.sv bnc_exd_sharers.sv bnc_exd_sharers_formal.sv --top bnc_exd_sharers_formal
prep -top bnc_exd_sharers_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/exd/bnc_exd_sharers.sv
bnc_exd_sharers_formal.sv
