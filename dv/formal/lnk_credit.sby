[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . aeg_lnk_fifo.v aeg_rr_pick.v aeg_lnk_tx.v aeg_lnk_tx_sva.sv lnk_credit.sv --top fv_lnk_credit
prep -top fv_lnk_credit

[files]
../../rtl/include/aeg_defs.vh
../../rtl/include/aeg_prefix.vh
../../rtl/lib/aeg_rr_pick.v
../../rtl/lnk/aeg_lnk_fifo.v
../../rtl/lnk/aeg_lnk_tx.v
../../rtl/lnk/aeg_lnk_tx_sva.sv
lnk_credit.sv
