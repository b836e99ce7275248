[tasks]
tx
rx

[options]
mode prove

[engines]
abc pdr

[script]
tx: read_slang -D FORMAL aeg_lnk_fifo.v aeg_lnk_fifo_sva.sv lnk_fifo.sv --top fv_lnk_fifo -G DEPTH=4 -G ADDR_W=2 -G POPS=3
rx: read_slang -D FORMAL aeg_lnk_fifo.v aeg_lnk_fifo_sva.sv lnk_fifo.sv --top fv_lnk_fifo -G DEPTH=8 -G ADDR_W=3 -G POPS=1
prep -top fv_lnk_fifo

[files]
../../rtl/lnk/aeg_lnk_fifo.v
../../rtl/lnk/aeg_lnk_fifo_sva.sv
lnk_fifo.sv
