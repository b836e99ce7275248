[tasks]
hom
rqt

[options]
mode prove

[engines]
abc pdr

[script]
hom: read_slang -D FORMAL -I . aeg_rr_pick.v aeg_lnk_merge.v aeg_lnk_merge_sva.sv lnk_merge.sv --top fv_lnk_merge -G SOURCES=5
rqt: read_slang -D FORMAL -I . aeg_rr_pick.v aeg_lnk_merge.v aeg_lnk_merge_sva.sv lnk_merge.sv --top fv_lnk_merge -G SOURCES=4
prep -top fv_lnk_merge

[files]
../../rtl/include/aeg_defs.vh
../../rtl/include/aeg_prefix.vh
../../rtl/lib/aeg_rr_pick.v
../../rtl/lnk/aeg_lnk_merge.v
../../rtl/lnk/aeg_lnk_merge_sva.sv
lnk_merge.sv
