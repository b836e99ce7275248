bind aeg_top aeg_tb_port_chk u_tb_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .llc_req_ready(llc_req_ready),
    .llc_wb_ready(llc_wb_ready),
    .llc_snp_rsp_ready(llc_snp_rsp_ready),
    .mem_rsp_ready(mem_rsp_ready),
    .lnk_rx_ready(lnk_rx_ready),
    .llc_rsp_valid(llc_rsp_valid),
    .llc_rsp_ready(llc_rsp_ready),
    .llc_rsp_addr(llc_rsp_addr),
    .llc_rsp_state(llc_rsp_state),
    .llc_rsp_data(llc_rsp_data),
    .llc_snp_valid(llc_snp_valid),
    .llc_snp_ready(llc_snp_ready),
    .llc_snp_opc(llc_snp_opc),
    .llc_snp_addr(llc_snp_addr),
    .llc_snp_tag(llc_snp_tag),
    .mem_req_valid(mem_req_valid),
    .mem_req_ready(mem_req_ready),
    .mem_req_write(mem_req_write),
    .mem_req_addr(mem_req_addr),
    .mem_req_tag(mem_req_tag),
    .mem_req_data(mem_req_data),
    .lnk_tx_valid(lnk_tx_valid),
    .lnk_tx_ready(lnk_tx_ready),
    .lnk_tx_flit(lnk_tx_flit)
);

bind aeg_hom aeg_tb_hom_chk u_tb_hom_chk (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .ser_valid(hom_ser_valid),
    .ser_addr(hom_ser_addr),
    .ser_opc(4'(hom_ser_opc)),
    .ser_rsoc(hom_ser_rsoc),
    .ser_rid(hom_ser_rid),
    .ser_sset(hom_ser_sset),
    .rsp_valid(hom_rsp_valid),
    .rsp_ready(lnk_hom_rsp_ready),
    .rsp_msg(hom_rsp_msg),
    .rsp_dst(hom_rsp_dst)
);

bind aeg_rqt aeg_tb_rqt_chk u_tb_rqt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .req_valid(rqt_req_valid),
    .req_ready(lnk_req_ready),
    .req_msg(rqt_req_msg),
    .rsp_valid(rqt_rsp_valid),
    .rsp_ready(lnk_rqt_rsp_ready),
    .rsp_msg(rqt_rsp_msg)
);
