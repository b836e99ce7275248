bind aeg_rqt aeg_rqt_cov u_rqt_cov (
    .clk(clk),
    .rst_n(rst_n),
    .snp_res(snp_res),
    .res_rstate(rfa_res_rstate),
    .snp_region(snp_region),
    .looked(trk_looked),
    .mark_set(mark_set),
    .sset(trk_sset),
    .dep_write({fresh_rd_q, fresh_bv_q, fresh_wb_q}),
    .dep_id({fresh_rd_id_q, fresh_bv_id_q, fresh_wb_id_q}),
    .dep_rows({deps_rd, deps_bv, deps_wb}),
    .epoch(trk_epoch)
);

bind aeg_rfa aeg_rfa_cov u_rfa_cov (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .valid_p1(valid_p1),
    .type_p1(op_p1[3:0]),
    .fwd_buffer(bank_fwd_hit[bank_p1]),
    .fwd_last(last_wr_match_p1),
    .valid_p3(valid_p3),
    .type_p3(type_p3),
    .row_p3(row_p3),
    .hit_p3(hit_p3),
    .rse_row(rse_row),
    .rse_row_write(rse_row_write),
    .rsv_valid(u_rsv.rsv_valid_q),
    .rsv_sweep(u_rsv.rsv_sweep_q),
    .rsv_wake(rsv_wake_valid_q),
    .rsv_pass(u_rsv.pass),
    .rsv_pass_sweep(u_rsv.pass_sweep),
    .rsv_assign(u_rsv.res_assign),
    .res_valid(rfa_res_valid),
    .res_type(rfa_res_type),
    .res_retry(rfa_res_retry),
    .res_park_slot(rfa_res_park_slot),
    .res_sset(rfa_res_sset),
    .res_rstate(rfa_res_rstate),
    .res_filter_en(rfa_res_filter_en),
    .res_swp_pinned(rfa_res_swp_pinned)
);

bind aeg_lnk_tx aeg_lnk_cov u_lnk_cov (
    .clk(clk),
    .rst_n(rst_n),
    .up(state_q == 2'd2),
    .credit_rd(credit_q[0]),
    .credit_wb(credit_q[1]),
    .credit_snp(credit_q[2]),
    .count_rd(rd_count),
    .count_wb(wb_count),
    .count_snp(snp_count)
);

bind aeg_biv aeg_biv_cov u_biv_cov (
    .clk(clk),
    .rst_n(rst_n),
    .free_mask(biv_free_mask),
    .slot_freed(biv_slot_freed)
);

bind aeg_cfg aeg_cfg_cov u_cfg_cov (
    .clk(clk),
    .rst_n(rst_n),
    .lnk_err_valid(lnk_err_valid),
    .lnk_err_code(lnk_err_code),
    .hom_err_valid(hom_err_valid),
    .hom_err_code(hom_err_code),
    .rqt_err_valid(rqt_err_valid),
    .rqt_err_code(rqt_err_code)
);

bind aeg_top aeg_top_cov u_top_cov (
    .clk(clk),
    .rst_n(rst_n_sync),
    .socket_id(socket_id),
    .res_valid(rfa_res_valid),
    .res_type(rfa_res_type),
    .res_soc(rfa_res_soc),
    .res_park_slot(rfa_res_park_slot),
    .res_slot_hit(rfa_res_slot_hit),
    .res_slot(rfa_res_slot),
    .res_vic_valid(rfa_res_vic_valid),
    .res_vic_slot(rfa_res_vic_slot),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .paddr(paddr),
    .pwdata(pwdata),
    .tx_valid(lnk_tx_valid),
    .tx_ready(lnk_tx_ready),
    .tx_flit(lnk_tx_flit),
    .wb_valid(llc_wb_valid),
    .wb_ready(llc_wb_ready),
    .wb_addr(llc_wb_addr),
    .snp_valid(llc_snp_valid),
    .snp_ready(llc_snp_ready),
    .snp_opc(llc_snp_opc),
    .snp_addr(llc_snp_addr),
    .wbq_valid(snp_wbq_valid),
    .wbq_ready(rqt_wbq_ready)
);
