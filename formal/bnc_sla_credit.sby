[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
cover: vcd off

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_fifo.sv bnc_sla_pkg.sv bnc_sla_pack.sv bnc_sla_credit_formal.sv --top bnc_sla_credit_formal -G SOCKET_CREDITS=64
cover: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_fifo.sv bnc_sla_pkg.sv bnc_sla_pack.sv bnc_sla_credit_formal.sv --top bnc_sla_credit_formal -G SOCKET_CREDITS=64
prove: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_fifo.sv bnc_sla_pkg.sv bnc_sla_pack.sv bnc_sla_credit_formal.sv --top bnc_sla_credit_formal -G SOCKET_CREDITS=64
prep -top bnc_sla_credit_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/common/bnc_ffs.sv
../rtl/common/bnc_fifo.sv
../rtl/sla/bnc_sla_pkg.sv
../rtl/sla/bnc_sla_pack.sv
bnc_sla_credit_formal.sv
