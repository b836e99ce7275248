rtl/biv/aeg_biv_sva.sv
rtl/cfg/aeg_cfg_sva.sv
rtl/cfg/aeg_cfg_cnt_sva.sv
rtl/hom/aeg_hom_sva.sv
rtl/lnk/aeg_lnk_sva.sv
rtl/rfa/aeg_rfa_sva.sv
rtl/rqt/aeg_rqt_sva.sv
rtl/snp/aeg_snp_sva.sv
rtl/lnk/aeg_lnk_fifo_sva.sv
rtl/lnk/aeg_lnk_local_queue_sva.sv
rtl/lnk/aeg_lnk_merge_sva.sv
rtl/lnk/aeg_lnk_tx_sva.sv
rtl/hom/aeg_hom_blt_sva.sv
rtl/rqt/aeg_rqt_pool_sva.sv
rtl/rfa/aeg_rfa_arb_sva.sv
rtl/hom/aeg_hom_id_sva.sv
rtl/rqt/aeg_rqt_id_sva.sv
rtl/rfa/aeg_rfa_row_sva.sv
