[tasks]
prove
walk

[options]
prove: mode prove
prove: depth 3
walk: mode bmc
walk: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I . fv_ram.v aeg_rfa.v aeg_rfa_arb.v aeg_rfa_rank.v aeg_rfa_repl.v aeg_rfa_rsv.v aeg_rfa_wbuf.v aeg_rfa_row_sva.sv rfa_row.sv --top fv_rfa_row
walk: read_slang -D FORMAL -D WALK -I . fv_ram.v aeg_rfa.v aeg_rfa_arb.v aeg_rfa_rank.v aeg_rfa_repl.v aeg_rfa_rsv.v aeg_rfa_wbuf.v aeg_rfa_row_sva.sv rfa_row.sv --top fv_rfa_row
prep -flatten -top fv_rfa_row
setundef -undriven -anyseq

[files]
../../rtl/include/aeg_defs.vh
../../rtl/rfa/aeg_rfa.v
../../rtl/rfa/aeg_rfa_arb.v
../../rtl/rfa/aeg_rfa_rank.v
../../rtl/rfa/aeg_rfa_repl.v
../../rtl/rfa/aeg_rfa_rsv.v
../../rtl/rfa/aeg_rfa_wbuf.v
../../rtl/rfa/aeg_rfa_row_sva.sv
fv_ram.v
rfa_row.sv
