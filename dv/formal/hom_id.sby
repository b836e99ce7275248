[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . fv_regfile.v aeg_rf_1r1w_512.v aeg_rr_pick.v aeg_rr_pick_late.v aeg_hom.v aeg_hom_arv.v aeg_hom_blt.v aeg_hom_in.v aeg_hom_mem.v aeg_hom_msg.v aeg_hom_ser.v aeg_hom_wbt.v aeg_hom_id_sva.sv hom_id.sv --top fv_hom_id
prep -top fv_hom_id

[files]
../../rtl/include/aeg_defs.vh
../../rtl/include/aeg_prefix.vh
../../rtl/lib/aeg_rf_1r1w_512.v
../../rtl/lib/aeg_rr_pick.v
../../rtl/lib/aeg_rr_pick_late.v
../../rtl/hom/aeg_hom.v
../../rtl/hom/aeg_hom_arv.v
../../rtl/hom/aeg_hom_blt.v
../../rtl/hom/aeg_hom_in.v
../../rtl/hom/aeg_hom_mem.v
../../rtl/hom/aeg_hom_msg.v
../../rtl/hom/aeg_hom_ser.v
../../rtl/hom/aeg_hom_wbt.v
../../rtl/hom/aeg_hom_id_sva.sv
fv_regfile.v
hom_id.sv
