module aeg_top (
    input wire clk,
    input wire rst_n,

    // straps
    input wire [1:0] socket_id,
    input wire [3:0] socket_present,

    // llc requests
    input wire llc_req_valid,
    output wire llc_req_ready,
    input wire llc_req_opc,
    input wire [41:0] llc_req_addr,

    // llc writebacks and clean evictions
    input wire llc_wb_valid,
    output wire llc_wb_ready,
    input wire llc_wb_opc,
    input wire [41:0] llc_wb_addr,
    input wire [511:0] llc_wb_data,

    // llc fills
    output wire llc_rsp_valid,
    input wire llc_rsp_ready,
    output wire [41:0] llc_rsp_addr,
    output wire [1:0] llc_rsp_state,
    output wire [511:0] llc_rsp_data,

    // llc snoops
    output wire llc_snp_valid,
    input wire llc_snp_ready,
    output wire [1:0] llc_snp_opc,
    output wire [41:0] llc_snp_addr,
    output wire [8:0] llc_snp_tag,

    // llc snoop responses
    input wire llc_snp_rsp_valid,
    output wire llc_snp_rsp_ready,
    input wire [8:0] llc_snp_rsp_tag,
    input wire [1:0] llc_snp_rsp_state,
    input wire [511:0] llc_snp_rsp_data,

    // memory requests
    output wire mem_req_valid,
    input wire mem_req_ready,
    output wire mem_req_write,
    output wire [41:0] mem_req_addr,
    output wire [5:0] mem_req_tag,
    output wire [511:0] mem_req_data,

    // memory responses
    input wire mem_rsp_valid,
    output wire mem_rsp_ready,
    input wire [5:0] mem_rsp_tag,
    input wire mem_rsp_write,
    input wire [511:0] mem_rsp_data,

    // socket links, port k in bits [256*k +: 256]
    output wire [2:0] lnk_tx_valid,
    input wire [2:0] lnk_tx_ready,
    output wire [767:0] lnk_tx_flit,
    input wire [2:0] lnk_rx_valid,
    output wire [2:0] lnk_rx_ready,
    input wire [767:0] lnk_rx_flit,

    // apb4 slave
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire pready,
    output wire [31:0] prdata,
    output wire pslverr,

    output wire irq
);

  `include "aeg_defs.vh"

  wire rst_n_sync;

  // configuration
  wire cfg_filter_en;
  wire [AEG_WAYS-1:0] cfg_way_mask;
  wire [AEG_SOCKS-1:0] cfg_members;
  wire cfg_epoch;
  wire [5:0] cfg_home_shift;
  wire [7:0] cfg_home_map;
  wire cfg_req_enable;
  wire cfg_swp_way_start;
  wire cfg_swp_depart_start;
  wire [AEG_SOCK_W-1:0] cfg_swp_depart_socket;
  wire cfg_swp_flush_start;

  // filter status
  wire rfa_init_done;

  // filter op channels
  wire rqt_req_op_valid;
  wire rfa_req_op_ready;
  wire [AEG_OP_W-1:0] rqt_req_op;
  wire rqt_mrg_valid;
  wire rfa_mrg_ready;
  wire [AEG_OP_W-1:0] rqt_mrg_op;
  wire rqt_rpl_valid;
  wire rfa_rpl_ready;
  wire [AEG_OP_W-1:0] rqt_rpl_op;
  wire rqt_cancel_p1;
  wire snp_op_valid;
  wire rfa_snp_op_ready;
  wire [AEG_OP_W-1:0] snp_op;
  wire biv_swp_valid;
  wire rfa_swp_ready;
  wire [AEG_OP_W-1:0] biv_swp_op;

  // p2 searches
  wire rfa_qry_valid_p2;
  wire [AEG_OPT_W-1:0] rfa_qry_type_p2;
  wire [AEG_LINE_W-1:0] rfa_qry_addr_p2;
  wire [AEG_WAYS-1:0] rqt_pin_mask_p2;
  wire [AEG_WAYS-1:0] rqt_learn_mask_p2;
  wire rqt_line_busy_p2;
  wire rqt_region_busy_p2;
  wire biv_slot_hit_p2;
  wire [AEG_BIV_W-1:0] biv_slot_idx_p2;
  wire [AEG_LINES-1:0] biv_slot_pres_p2;
  wire [AEG_BIV_N-1:0] biv_free_mask;

  // wake events
  wire rqt_wake_valid;
  wire [AEG_BANK_W-1:0] rqt_wake_bank;
  wire [AEG_SET_W-1:0] rqt_wake_set;
  wire biv_slot_freed;
  wire rfa_rsv_wake_valid;
  wire [AEG_BANK_W-1:0] rfa_rsv_wake_bank;
  wire [AEG_SET_W-1:0] rfa_rsv_wake_set;
  wire rfa_rsv_wake_rd;
  wire [AEG_RQT_W-1:0] rfa_rsv_wake_id;

  // p3 next state
  wire [AEG_OP_W-1:0] rfa_p3_op;
  wire [AEG_ROW_W-1:0] rfa_p3_row;
  wire [AEG_WAYS-1:0] rfa_p3_hit;
  wire [AEG_WAYS-1:0] rfa_p3_alloc;
  wire rfa_p3_filter_en;
  wire [AEG_SOCKS-1:0] rfa_p3_members;
  wire rfa_p3_line_busy;
  wire rfa_p3_region_busy;
  wire rfa_p3_slot_hit;
  wire [AEG_LINES-1:0] rfa_p3_slot_pres;
  wire [AEG_ROW_W-1:0] rse_row;
  wire rse_row_write;
  wire [AEG_SOCKS-1:0] rse_sset;
  wire rse_line_pres;
  wire rse_region_pres;
  wire rse_changed;

  // filter result bus
  wire rfa_res_valid;
  wire [AEG_OPT_W-1:0] rfa_res_type;
  wire [AEG_RQT_W-1:0] rfa_res_id;
  wire [AEG_LINE_W-1:0] rfa_res_addr;
  wire [AEG_SOCK_W-1:0] rfa_res_soc;
  wire rfa_res_hit;
  wire [AEG_WAY_W-1:0] rfa_res_way;
  wire rfa_res_retry;
  wire rfa_res_park_slot;
  wire rfa_res_wake;
  wire [AEG_SOCKS-1:0] rfa_res_sset;
  wire [AEG_RST_W-1:0] rfa_res_rstate;
  wire [AEG_SOCKS-1:0] rfa_res_rshr;
  wire rfa_res_epoch;
  // mode field of the result, read by the filter unit bench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire rfa_res_filter_en;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rfa_res_line_pres;
  wire rfa_res_region_pres;
  wire rfa_res_slot_hit;
  wire [AEG_BIV_W-1:0] rfa_res_slot;
  wire rfa_res_vic_valid;
  wire [AEG_BIV_W-1:0] rfa_res_vic_slot;
  wire [AEG_REGION_W-1:0] rfa_res_vic_region;
  wire [AEG_LINES-1:0] rfa_res_vic_pres;
  wire rfa_res_swp_pinned;

  // requester messages
  wire rqt_req_valid;
  wire lnk_req_ready;
  wire [AEG_MSG_W-1:0] rqt_req_msg;
  wire [AEG_SOCK_W-1:0] rqt_req_dst;
  wire [2*AEG_SOCKS-1:0] lnk_req_room;
  wire rqt_rsp_valid;
  wire lnk_rqt_rsp_ready;
  wire [AEG_MSG_W-1:0] rqt_rsp_msg;
  wire [AEG_SOCK_W-1:0] rqt_rsp_dst;
  wire [AEG_DATA_W-1:0] rqt_rsp_data;
  wire lnk_rqt_valid;
  wire rqt_in_ready;
  wire [AEG_MSG_W-1:0] lnk_rqt_msg;
  wire [AEG_SOCK_W-1:0] lnk_rqt_src;
  wire [AEG_DATA_W-1:0] lnk_rqt_data;

  // home messages
  wire [AEG_SOCKS-1:0] lnk_hom_rd_valid;
  wire [AEG_SOCKS-1:0] hom_rd_ready;
  wire [AEG_SOCKS*AEG_MSG_W-1:0] lnk_hom_rd_msg;
  wire [AEG_SOCKS-1:0] lnk_hom_wb_valid;
  wire [AEG_SOCKS-1:0] hom_wb_ready;
  wire [AEG_SOCKS*AEG_MSG_W-1:0] lnk_hom_wb_msg;
  wire lnk_hom_valid;
  wire hom_in_ready;
  wire [AEG_MSG_W-1:0] lnk_hom_msg;
  wire [AEG_SOCK_W-1:0] lnk_hom_src;
  wire [AEG_DATA_W-1:0] lnk_hom_data;
  wire [AEG_SOCKS-1:0] hom_snp_valid;
  wire [AEG_SOCKS-1:0] lnk_snp_ready;
  wire [AEG_SOCKS*AEG_MSG_W-1:0] hom_snp_msg;
  wire hom_rsp_valid;
  wire lnk_hom_rsp_ready;
  wire [AEG_MSG_W-1:0] hom_rsp_msg;
  wire [AEG_SOCK_W-1:0] hom_rsp_dst;
  wire [AEG_DATA_W-1:0] hom_rsp_data;

  // snoop responder messages
  wire [AEG_SOCKS-1:0] lnk_snp_valid;
  wire [AEG_SOCKS-1:0] snp_in_ready;
  wire [AEG_SOCKS*AEG_MSG_W-1:0] lnk_snp_msg;
  wire snp_rsp_valid;
  wire lnk_snp_rsp_ready;
  wire [AEG_MSG_W-1:0] snp_rsp_msg;
  wire [AEG_SOCK_W-1:0] snp_rsp_dst;
  wire [AEG_DATA_W-1:0] snp_rsp_data;

  // writeback tracker search
  wire snp_wbq_valid;
  wire rqt_wbq_ready;
  wire [AEG_LINE_W-1:0] snp_wbq_addr;
  wire [AEG_SNP_W-1:0] snp_wbq_id;
  wire rqt_wbq_valid;
  wire [AEG_SNP_W-1:0] rqt_wbq_id;
  wire rqt_wbq_hit;
  wire [AEG_DATA_W-1:0] rqt_wbq_data;

  // back-invalidation
  wire biv_rsv_valid;
  wire rqt_rsv_ready;
  wire [AEG_LINE_W-1:0] biv_rsv_addr;
  wire [AEG_RQT_W-1:0] rqt_rsv_id;
  wire biv_fin_valid;
  wire [AEG_RQT_W-1:0] biv_fin_id;
  wire biv_fin_dirty;
  wire [AEG_DATA_W-1:0] biv_fin_data;
  wire biv_binv_valid;
  wire snp_binv_ready;
  wire [AEG_LINE_W-1:0] biv_binv_addr;
  wire [AEG_LLC_TAG_W-1:0] biv_binv_tag;
  wire snp_biv_valid;
  wire [AEG_LLC_TAG_W-1:0] snp_biv_tag;
  wire [1:0] snp_biv_state;
  wire [AEG_DATA_W-1:0] snp_biv_data;
  wire biv_swp_busy;
  wire [AEG_SET_W+AEG_BANK_W:0] biv_swp_progress;

  // status and errors
  wire [1:0] rqt_epoch_active;
  wire rqt_read_active;
  wire lnk_err_valid;
  wire [AEG_ERR_W-1:0] lnk_err_code;
  wire [31:0] lnk_err_info;
  wire hom_err_valid;
  wire [AEG_ERR_W-1:0] hom_err_code;
  wire [31:0] hom_err_info;
  wire rqt_err_valid;
  wire [AEG_ERR_W-1:0] rqt_err_code;
  wire [31:0] rqt_err_info;
  wire [AEG_PORTS-1:0] lnk_port_up;

  aeg_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_sync)
  );

  aeg_cfg u_cfg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .socket_present(socket_present),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg_filter_en(cfg_filter_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_members(cfg_members),
      .cfg_epoch(cfg_epoch),
      .cfg_home_shift(cfg_home_shift),
      .cfg_home_map(cfg_home_map),
      .cfg_req_enable(cfg_req_enable),
      .cfg_swp_way_start(cfg_swp_way_start),
      .cfg_swp_depart_start(cfg_swp_depart_start),
      .cfg_swp_depart_socket(cfg_swp_depart_socket),
      .cfg_swp_flush_start(cfg_swp_flush_start),
      .rfa_init_done(rfa_init_done),
      .rqt_epoch_active(rqt_epoch_active),
      .rqt_read_active(rqt_read_active),
      .biv_swp_busy(biv_swp_busy),
      .biv_swp_progress(biv_swp_progress),
      .lnk_err_valid(lnk_err_valid),
      .lnk_err_code(lnk_err_code),
      .lnk_err_info(lnk_err_info),
      .hom_err_valid(hom_err_valid),
      .hom_err_code(hom_err_code),
      .hom_err_info(hom_err_info),
      .rqt_err_valid(rqt_err_valid),
      .rqt_err_code(rqt_err_code),
      .rqt_err_info(rqt_err_info),
      .lnk_port_up(lnk_port_up),
      .biv_free_mask(biv_free_mask),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_line_pres(rfa_res_line_pres),
      .llc_snp_valid(llc_snp_valid),
      .llc_snp_ready(llc_snp_ready),
      .llc_snp_opc(llc_snp_opc),
      .llc_snp_rsp_valid(llc_snp_rsp_valid),
      .llc_snp_rsp_ready(llc_snp_rsp_ready),
      .llc_wb_valid(llc_wb_valid),
      .llc_wb_ready(llc_wb_ready),
      .llc_wb_opc(llc_wb_opc),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .rqt_req_valid(rqt_req_valid),
      .lnk_req_ready(lnk_req_ready),
      .rqt_req_msg(rqt_req_msg)
  );

  aeg_rfa u_rfa (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_filter_en(cfg_filter_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_members(cfg_members),
      .cfg_epoch(cfg_epoch),
      .rqt_mrg_valid(rqt_mrg_valid),
      .rfa_mrg_ready(rfa_mrg_ready),
      .rqt_mrg_op(rqt_mrg_op),
      .snp_op_valid(snp_op_valid),
      .rfa_snp_op_ready(rfa_snp_op_ready),
      .snp_op(snp_op),
      .rqt_req_op_valid(rqt_req_op_valid),
      .rfa_req_op_ready(rfa_req_op_ready),
      .rqt_req_op(rqt_req_op),
      .rqt_rpl_valid(rqt_rpl_valid),
      .rfa_rpl_ready(rfa_rpl_ready),
      .rqt_rpl_op(rqt_rpl_op),
      .biv_swp_valid(biv_swp_valid),
      .rfa_swp_ready(rfa_swp_ready),
      .biv_swp_op(biv_swp_op),
      .rqt_cancel_p1(rqt_cancel_p1),
      .rfa_qry_valid_p2(rfa_qry_valid_p2),
      .rfa_qry_type_p2(rfa_qry_type_p2),
      .rfa_qry_addr_p2(rfa_qry_addr_p2),
      .rqt_pin_mask_p2(rqt_pin_mask_p2),
      .rqt_learn_mask_p2(rqt_learn_mask_p2),
      .rqt_line_busy_p2(rqt_line_busy_p2),
      .rqt_region_busy_p2(rqt_region_busy_p2),
      .biv_slot_hit_p2(biv_slot_hit_p2),
      .biv_slot_idx_p2(biv_slot_idx_p2),
      .biv_slot_pres_p2(biv_slot_pres_p2),
      .biv_free_mask(biv_free_mask),
      .rqt_wake_valid(rqt_wake_valid),
      .rqt_wake_bank(rqt_wake_bank),
      .rqt_wake_set(rqt_wake_set),
      .rfa_rsv_wake_valid(rfa_rsv_wake_valid),
      .rfa_rsv_wake_bank(rfa_rsv_wake_bank),
      .rfa_rsv_wake_set(rfa_rsv_wake_set),
      .rfa_rsv_wake_rd(rfa_rsv_wake_rd),
      .rfa_rsv_wake_id(rfa_rsv_wake_id),
      .biv_slot_freed(biv_slot_freed),
      .rfa_p3_op(rfa_p3_op),
      .rfa_p3_row(rfa_p3_row),
      .rfa_p3_hit(rfa_p3_hit),
      .rfa_p3_alloc(rfa_p3_alloc),
      .rfa_p3_filter_en(rfa_p3_filter_en),
      .rfa_p3_members(rfa_p3_members),
      .rfa_p3_line_busy(rfa_p3_line_busy),
      .rfa_p3_region_busy(rfa_p3_region_busy),
      .rfa_p3_slot_hit(rfa_p3_slot_hit),
      .rfa_p3_slot_pres(rfa_p3_slot_pres),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write),
      .rse_sset(rse_sset),
      .rse_line_pres(rse_line_pres),
      .rse_region_pres(rse_region_pres),
      .rse_changed(rse_changed),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_id(rfa_res_id),
      .rfa_res_addr(rfa_res_addr),
      .rfa_res_soc(rfa_res_soc),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_way(rfa_res_way),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_wake(rfa_res_wake),
      .rfa_res_sset(rfa_res_sset),
      .rfa_res_rstate(rfa_res_rstate),
      .rfa_res_rshr(rfa_res_rshr),
      .rfa_res_epoch(rfa_res_epoch),
      .rfa_res_filter_en(rfa_res_filter_en),
      .rfa_res_line_pres(rfa_res_line_pres),
      .rfa_res_region_pres(rfa_res_region_pres),
      .rfa_res_slot_hit(rfa_res_slot_hit),
      .rfa_res_slot(rfa_res_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_vic_slot(rfa_res_vic_slot),
      .rfa_res_vic_region(rfa_res_vic_region),
      .rfa_res_vic_pres(rfa_res_vic_pres),
      .rfa_res_swp_pinned(rfa_res_swp_pinned)
  );

  aeg_rse u_rse (
      .socket_id(socket_id),
      .rfa_p3_op(rfa_p3_op),
      .rfa_p3_row(rfa_p3_row),
      .rfa_p3_hit(rfa_p3_hit),
      .rfa_p3_alloc(rfa_p3_alloc),
      .rfa_p3_filter_en(rfa_p3_filter_en),
      .rfa_p3_members(rfa_p3_members),
      .rfa_p3_line_busy(rfa_p3_line_busy),
      .rfa_p3_region_busy(rfa_p3_region_busy),
      .rfa_p3_slot_hit(rfa_p3_slot_hit),
      .rfa_p3_slot_pres(rfa_p3_slot_pres),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write),
      .rse_sset(rse_sset),
      .rse_line_pres(rse_line_pres),
      .rse_region_pres(rse_region_pres),
      .rse_changed(rse_changed)
  );

  aeg_rqt u_rqt (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_home_shift(cfg_home_shift),
      .cfg_home_map(cfg_home_map),
      .cfg_req_enable(cfg_req_enable),
      .cfg_epoch(cfg_epoch),
      .cfg_members(cfg_members),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_opc(llc_req_opc),
      .llc_req_addr(llc_req_addr),
      .llc_wb_valid(llc_wb_valid),
      .llc_wb_ready(llc_wb_ready),
      .llc_wb_opc(llc_wb_opc),
      .llc_wb_addr(llc_wb_addr),
      .llc_wb_data(llc_wb_data),
      .llc_rsp_valid(llc_rsp_valid),
      .llc_rsp_ready(llc_rsp_ready),
      .llc_rsp_addr(llc_rsp_addr),
      .llc_rsp_state(llc_rsp_state),
      .llc_rsp_data(llc_rsp_data),
      .rqt_req_op_valid(rqt_req_op_valid),
      .rfa_req_op_ready(rfa_req_op_ready),
      .rqt_req_op(rqt_req_op),
      .rqt_mrg_valid(rqt_mrg_valid),
      .rfa_mrg_ready(rfa_mrg_ready),
      .rqt_mrg_op(rqt_mrg_op),
      .rqt_rpl_valid(rqt_rpl_valid),
      .rfa_rpl_ready(rfa_rpl_ready),
      .rqt_rpl_op(rqt_rpl_op),
      .rqt_cancel_p1(rqt_cancel_p1),
      .rfa_qry_valid_p2(rfa_qry_valid_p2),
      .rfa_qry_type_p2(rfa_qry_type_p2),
      .rfa_qry_addr_p2(rfa_qry_addr_p2),
      .rqt_pin_mask_p2(rqt_pin_mask_p2),
      .rqt_learn_mask_p2(rqt_learn_mask_p2),
      .rqt_line_busy_p2(rqt_line_busy_p2),
      .rqt_region_busy_p2(rqt_region_busy_p2),
      .rqt_wake_valid(rqt_wake_valid),
      .rqt_wake_bank(rqt_wake_bank),
      .rqt_wake_set(rqt_wake_set),
      .rfa_rsv_wake_valid(rfa_rsv_wake_valid),
      .rfa_rsv_wake_bank(rfa_rsv_wake_bank),
      .rfa_rsv_wake_set(rfa_rsv_wake_set),
      .rfa_rsv_wake_rd(rfa_rsv_wake_rd),
      .rfa_rsv_wake_id(rfa_rsv_wake_id),
      .biv_slot_freed(biv_slot_freed),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_id(rfa_res_id),
      .rfa_res_addr(rfa_res_addr),
      .rfa_res_soc(rfa_res_soc),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_way(rfa_res_way),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_wake(rfa_res_wake),
      .rfa_res_sset(rfa_res_sset),
      .rfa_res_rstate(rfa_res_rstate),
      .rfa_res_rshr(rfa_res_rshr),
      .rfa_res_epoch(rfa_res_epoch),
      .rqt_req_valid(rqt_req_valid),
      .lnk_req_ready(lnk_req_ready),
      .rqt_err_valid(rqt_err_valid),
      .rqt_err_code(rqt_err_code),
      .rqt_err_info(rqt_err_info),
      .rqt_req_msg(rqt_req_msg),
      .rqt_req_dst(rqt_req_dst),
      .lnk_req_room(lnk_req_room),
      .rqt_rsp_valid(rqt_rsp_valid),
      .lnk_rqt_rsp_ready(lnk_rqt_rsp_ready),
      .rqt_rsp_msg(rqt_rsp_msg),
      .rqt_rsp_dst(rqt_rsp_dst),
      .rqt_rsp_data(rqt_rsp_data),
      .lnk_rqt_valid(lnk_rqt_valid),
      .rqt_in_ready(rqt_in_ready),
      .lnk_rqt_msg(lnk_rqt_msg),
      .lnk_rqt_src(lnk_rqt_src),
      .lnk_rqt_data(lnk_rqt_data),
      .snp_wbq_valid(snp_wbq_valid),
      .rqt_wbq_ready(rqt_wbq_ready),
      .snp_wbq_addr(snp_wbq_addr),
      .snp_wbq_id(snp_wbq_id),
      .rqt_wbq_valid(rqt_wbq_valid),
      .rqt_wbq_id(rqt_wbq_id),
      .rqt_wbq_hit(rqt_wbq_hit),
      .rqt_wbq_data(rqt_wbq_data),
      .biv_rsv_valid(biv_rsv_valid),
      .rqt_rsv_ready(rqt_rsv_ready),
      .biv_rsv_addr(biv_rsv_addr),
      .rqt_rsv_id(rqt_rsv_id),
      .biv_fin_valid(biv_fin_valid),
      .biv_fin_id(biv_fin_id),
      .biv_fin_dirty(biv_fin_dirty),
      .biv_fin_data(biv_fin_data),
      .rqt_epoch_active(rqt_epoch_active),
      .rqt_read_active(rqt_read_active)
  );

  aeg_hom u_hom (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .lnk_hom_rd_valid(lnk_hom_rd_valid),
      .hom_rd_ready(hom_rd_ready),
      .lnk_hom_rd_msg(lnk_hom_rd_msg),
      .lnk_hom_wb_valid(lnk_hom_wb_valid),
      .hom_wb_ready(hom_wb_ready),
      .lnk_hom_wb_msg(lnk_hom_wb_msg),
      .lnk_hom_valid(lnk_hom_valid),
      .hom_in_ready(hom_in_ready),
      .lnk_hom_msg(lnk_hom_msg),
      .lnk_hom_src(lnk_hom_src),
      .lnk_hom_data(lnk_hom_data),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .hom_snp_msg(hom_snp_msg),
      .hom_rsp_valid(hom_rsp_valid),
      .lnk_hom_rsp_ready(lnk_hom_rsp_ready),
      .hom_rsp_msg(hom_rsp_msg),
      .hom_rsp_dst(hom_rsp_dst),
      .hom_rsp_data(hom_rsp_data),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_write(mem_req_write),
      .mem_req_addr(mem_req_addr),
      .mem_req_tag(mem_req_tag),
      .mem_req_data(mem_req_data),
      .hom_err_valid(hom_err_valid),
      .hom_err_code(hom_err_code),
      .hom_err_info(hom_err_info),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_ready(mem_rsp_ready),
      .mem_rsp_tag(mem_rsp_tag),
      .mem_rsp_write(mem_rsp_write),
      .mem_rsp_data(mem_rsp_data)
  );

  aeg_snp u_snp (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .lnk_snp_valid(lnk_snp_valid),
      .snp_in_ready(snp_in_ready),
      .lnk_snp_msg(lnk_snp_msg),
      .snp_op_valid(snp_op_valid),
      .rfa_snp_op_ready(rfa_snp_op_ready),
      .snp_op(snp_op),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_id(rfa_res_id),
      .rfa_res_line_pres(rfa_res_line_pres),
      .rfa_res_region_pres(rfa_res_region_pres),
      .llc_snp_valid(llc_snp_valid),
      .llc_snp_ready(llc_snp_ready),
      .llc_snp_opc(llc_snp_opc),
      .llc_snp_addr(llc_snp_addr),
      .llc_snp_tag(llc_snp_tag),
      .llc_snp_rsp_valid(llc_snp_rsp_valid),
      .llc_snp_rsp_ready(llc_snp_rsp_ready),
      .llc_snp_rsp_tag(llc_snp_rsp_tag),
      .llc_snp_rsp_state(llc_snp_rsp_state),
      .llc_snp_rsp_data(llc_snp_rsp_data),
      .snp_rsp_valid(snp_rsp_valid),
      .lnk_snp_rsp_ready(lnk_snp_rsp_ready),
      .snp_rsp_msg(snp_rsp_msg),
      .snp_rsp_dst(snp_rsp_dst),
      .snp_rsp_data(snp_rsp_data),
      .snp_wbq_valid(snp_wbq_valid),
      .rqt_wbq_ready(rqt_wbq_ready),
      .snp_wbq_addr(snp_wbq_addr),
      .snp_wbq_id(snp_wbq_id),
      .rqt_wbq_valid(rqt_wbq_valid),
      .rqt_wbq_id(rqt_wbq_id),
      .rqt_wbq_hit(rqt_wbq_hit),
      .rqt_wbq_data(rqt_wbq_data),
      .biv_binv_valid(biv_binv_valid),
      .snp_binv_ready(snp_binv_ready),
      .biv_binv_addr(biv_binv_addr),
      .biv_binv_tag(biv_binv_tag),
      .snp_biv_valid(snp_biv_valid),
      .snp_biv_tag(snp_biv_tag),
      .snp_biv_state(snp_biv_state),
      .snp_biv_data(snp_biv_data)
  );

  aeg_biv u_biv (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_way_mask(cfg_way_mask),
      .cfg_swp_way_start(cfg_swp_way_start),
      .cfg_swp_depart_start(cfg_swp_depart_start),
      .cfg_swp_depart_socket(cfg_swp_depart_socket),
      .cfg_swp_flush_start(cfg_swp_flush_start),
      .biv_swp_busy(biv_swp_busy),
      .biv_swp_progress(biv_swp_progress),
      .biv_swp_valid(biv_swp_valid),
      .rfa_swp_ready(rfa_swp_ready),
      .biv_swp_op(biv_swp_op),
      .rfa_qry_valid_p2(rfa_qry_valid_p2),
      .rfa_qry_addr_p2(rfa_qry_addr_p2),
      .biv_slot_hit_p2(biv_slot_hit_p2),
      .biv_slot_idx_p2(biv_slot_idx_p2),
      .biv_slot_pres_p2(biv_slot_pres_p2),
      .biv_free_mask(biv_free_mask),
      .biv_slot_freed(biv_slot_freed),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_addr(rfa_res_addr),
      .rfa_res_slot_hit(rfa_res_slot_hit),
      .rfa_res_slot(rfa_res_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_vic_slot(rfa_res_vic_slot),
      .rfa_res_vic_region(rfa_res_vic_region),
      .rfa_res_vic_pres(rfa_res_vic_pres),
      .rfa_res_swp_pinned(rfa_res_swp_pinned),
      .biv_rsv_valid(biv_rsv_valid),
      .rqt_rsv_ready(rqt_rsv_ready),
      .biv_rsv_addr(biv_rsv_addr),
      .rqt_rsv_id(rqt_rsv_id),
      .biv_fin_valid(biv_fin_valid),
      .biv_fin_id(biv_fin_id),
      .biv_fin_dirty(biv_fin_dirty),
      .biv_fin_data(biv_fin_data),
      .biv_binv_valid(biv_binv_valid),
      .snp_binv_ready(snp_binv_ready),
      .biv_binv_addr(biv_binv_addr),
      .biv_binv_tag(biv_binv_tag),
      .snp_biv_valid(snp_biv_valid),
      .snp_biv_tag(snp_biv_tag),
      .snp_biv_state(snp_biv_state),
      .snp_biv_data(snp_biv_data)
  );

  aeg_lnk u_lnk (
      .clk(clk),
      .rst_n(rst_n_sync),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_members(cfg_members),
      .lnk_tx_valid(lnk_tx_valid),
      .lnk_tx_ready(lnk_tx_ready),
      .lnk_tx_flit(lnk_tx_flit),
      .lnk_rx_valid(lnk_rx_valid),
      .lnk_rx_ready(lnk_rx_ready),
      .lnk_rx_flit(lnk_rx_flit),
      .rqt_req_valid(rqt_req_valid),
      .lnk_req_ready(lnk_req_ready),
      .rqt_req_msg(rqt_req_msg),
      .rqt_req_dst(rqt_req_dst),
      .lnk_req_room(lnk_req_room),
      .rqt_rsp_valid(rqt_rsp_valid),
      .lnk_rqt_rsp_ready(lnk_rqt_rsp_ready),
      .rqt_rsp_msg(rqt_rsp_msg),
      .rqt_rsp_dst(rqt_rsp_dst),
      .rqt_rsp_data(rqt_rsp_data),
      .lnk_rqt_valid(lnk_rqt_valid),
      .rqt_in_ready(rqt_in_ready),
      .lnk_rqt_msg(lnk_rqt_msg),
      .lnk_rqt_src(lnk_rqt_src),
      .lnk_rqt_data(lnk_rqt_data),
      .lnk_hom_rd_valid(lnk_hom_rd_valid),
      .hom_rd_ready(hom_rd_ready),
      .lnk_hom_rd_msg(lnk_hom_rd_msg),
      .lnk_hom_wb_valid(lnk_hom_wb_valid),
      .hom_wb_ready(hom_wb_ready),
      .lnk_hom_wb_msg(lnk_hom_wb_msg),
      .lnk_hom_valid(lnk_hom_valid),
      .hom_in_ready(hom_in_ready),
      .lnk_hom_msg(lnk_hom_msg),
      .lnk_hom_src(lnk_hom_src),
      .lnk_hom_data(lnk_hom_data),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .hom_snp_msg(hom_snp_msg),
      .hom_rsp_valid(hom_rsp_valid),
      .lnk_hom_rsp_ready(lnk_hom_rsp_ready),
      .hom_rsp_msg(hom_rsp_msg),
      .hom_rsp_dst(hom_rsp_dst),
      .hom_rsp_data(hom_rsp_data),
      .lnk_snp_valid(lnk_snp_valid),
      .snp_in_ready(snp_in_ready),
      .lnk_snp_msg(lnk_snp_msg),
      .snp_rsp_valid(snp_rsp_valid),
      .lnk_snp_rsp_ready(lnk_snp_rsp_ready),
      .snp_rsp_msg(snp_rsp_msg),
      .snp_rsp_dst(snp_rsp_dst),
      .snp_rsp_data(snp_rsp_data),
      .lnk_err_valid(lnk_err_valid),
      .lnk_err_code(lnk_err_code),
      .lnk_err_info(lnk_err_info),
      .lnk_port_up(lnk_port_up)
  );

endmodule
