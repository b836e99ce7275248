rtl/lib/aeg_ram_sp_256x768.v
rtl/lib/aeg_rf_1r1w_512.v
rtl/lib/aeg_rst_sync.v
rtl/lib/aeg_rr_pick.v
rtl/lib/aeg_rr_pick_late.v
rtl/rse/aeg_rse.v
rtl/rfa/aeg_rfa.v
rtl/rfa/aeg_rfa_arb.v
rtl/rfa/aeg_rfa_rank.v
rtl/rfa/aeg_rfa_repl.v
rtl/rfa/aeg_rfa_rsv.v
rtl/rfa/aeg_rfa_wbuf.v
rtl/rqt/aeg_rqt.v
rtl/rqt/aeg_rqt_cam.v
rtl/rqt/aeg_rqt_dep.v
rtl/rqt/aeg_rqt_lbuf.v
rtl/rqt/aeg_rqt_ops.v
rtl/rqt/aeg_rqt_pool.v
rtl/rqt/aeg_rqt_rx.v
rtl/rqt/aeg_rqt_trk.v
rtl/rqt/aeg_rqt_tx.v
rtl/rqt/aeg_rqt_wake.v
rtl/rqt/aeg_rqt_wbs.v
rtl/hom/aeg_hom.v
rtl/hom/aeg_hom_arv.v
rtl/hom/aeg_hom_blt.v
rtl/hom/aeg_hom_in.v
rtl/hom/aeg_hom_mem.v
rtl/hom/aeg_hom_msg.v
rtl/hom/aeg_hom_ser.v
rtl/hom/aeg_hom_wbt.v
rtl/snp/aeg_snp.v
rtl/snp/aeg_snp_idq.v
rtl/biv/aeg_biv.v
rtl/biv/aeg_biv_swp.v
rtl/lnk/aeg_lnk.v
rtl/lnk/aeg_lnk_fifo.v
rtl/lnk/aeg_lnk_local_queue.v
rtl/lnk/aeg_lnk_merge.v
rtl/lnk/aeg_lnk_rx.v
rtl/lnk/aeg_lnk_rxq.v
rtl/lnk/aeg_lnk_tx.v
rtl/cfg/aeg_cfg.v
rtl/cfg/aeg_cfg_cnt.v
rtl/top/aeg_top.v
