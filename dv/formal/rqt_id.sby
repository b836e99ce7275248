[tasks]
full
small

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
full: read_slang -D FORMAL aeg_rqt_pool.v aeg_rqt_id_sva.sv rqt_id.sv --top fv_rqt_id
small: read_slang -D FORMAL aeg_rqt_pool.v aeg_rqt_id_sva.sv rqt_id.sv --top fv_rqt_id -G N=4 -G ID_W=2 -G CNT_W=3 -G WB_RSV=1 -G BV_RSV=1
prep -top fv_rqt_id

[files]
../../rtl/include/aeg_onehot.vh
../../rtl/include/aeg_prefix.vh
../../rtl/rqt/aeg_rqt_pool.v
../../rtl/rqt/aeg_rqt_id_sva.sv
rqt_id.sv
rqt_pool_env.svh
