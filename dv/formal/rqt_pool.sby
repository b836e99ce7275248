[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 8

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D FORMAL aeg_rqt_pool.v aeg_rqt_pool_sva.sv rqt_pool.sv --top fv_rqt_pool -G N=4 -G ID_W=2 -G CNT_W=3 -G WB_RSV=1 -G BV_RSV=1
prep -top fv_rqt_pool
prove: flatten
prove: techmap
prove: opt -fast
prove: setundef -anyseq

[files]
../../rtl/include/aeg_onehot.vh
../../rtl/include/aeg_prefix.vh
../../rtl/rqt/aeg_rqt_pool.v
../../rtl/rqt/aeg_rqt_pool_sva.sv
rqt_pool.sv
rqt_pool_env.svh
