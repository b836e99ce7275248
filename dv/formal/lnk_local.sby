[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . aeg_lnk_local_queue.v aeg_lnk_local_queue_sva.sv lnk_local.sv --top fv_lnk_local
prep -top fv_lnk_local

[files]
../../rtl/include/aeg_defs.vh
../../rtl/lnk/aeg_lnk_local_queue.v
../../rtl/lnk/aeg_lnk_local_queue_sva.sv
lnk_local.sv
