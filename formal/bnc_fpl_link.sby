[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 6
progress: mode bmc
progress: depth 16
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
prove: smtbmc yices
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_rr_arb.sv bnc_fifo.sv bnc_sp_ram.sv bnc_crc32c.sv bnc_fpl_beat_if.sv bnc_fpl_rx_stage.sv bnc_fpl_tx.sv bnc_fpl_rx.sv bnc_fpl_link_formal.sv --top bnc_fpl_link_formal
cover: read_slang -DFORMAL bnc_pkg.sv bnc_ffs.sv bnc_rr_arb.sv bnc_fifo.sv bnc_sp_ram.sv bnc_crc32c.sv bnc_fpl_beat_if.sv bnc_fpl_rx_stage.sv bnc_fpl_tx.sv bnc_fpl_rx.sv bnc_fpl_link_formal.sv --top bnc_fpl_link_formal
progress: read_slang -DFORMAL -DFORMAL_PROGRESS bnc_pkg.sv bnc_ffs.sv bnc_rr_arb.sv bnc_fifo.sv bnc_sp_ram.sv bnc_crc32c.sv bnc_fpl_beat_if.sv bnc_fpl_rx_stage.sv bnc_fpl_tx.sv bnc_fpl_rx.sv bnc_fpl_link_formal.sv --top bnc_fpl_link_formal
prep -top bnc_fpl_link_formal

[files]
../rtl/pkg/bnc_pkg.sv
../rtl/common/bnc_ffs.sv
../rtl/common/bnc_rr_arb.sv
../rtl/common/bnc_fifo.sv
../rtl/common/bnc_sp_ram.sv
../rtl/common/bnc_crc32c.sv
../rtl/fpl/bnc_fpl_beat_if.sv
../rtl/fpl/bnc_fpl_rx_stage.sv
../rtl/fpl/bnc_fpl_tx.sv
../rtl/fpl/bnc_fpl_rx.sv
bnc_fpl_link_formal.sv
