module aeg_rqt (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,
    input wire rfa_init_done,
    input wire [5:0] cfg_home_shift,
    input wire [7:0] cfg_home_map,
    input wire cfg_req_enable,
    input wire cfg_epoch,
    input wire [3:0] cfg_members,

    // llc requests, evictions and fills
    input wire llc_req_valid,
    output wire llc_req_ready,
    input wire llc_req_opc,
    input wire [41:0] llc_req_addr,
    input wire llc_wb_valid,
    output wire llc_wb_ready,
    input wire llc_wb_opc,
    input wire [41:0] llc_wb_addr,
    input wire [511:0] llc_wb_data,
    output wire llc_rsp_valid,
    input wire llc_rsp_ready,
    output wire [41:0] llc_rsp_addr,
    output wire [1:0] llc_rsp_state,
    output wire [511:0] llc_rsp_data,

    // filter ops
    output wire rqt_req_op_valid,
    input wire rfa_req_op_ready,
    output wire [66:0] rqt_req_op,
    output wire rqt_mrg_valid,
    input wire rfa_mrg_ready,
    output wire [66:0] rqt_mrg_op,
    output wire rqt_rpl_valid,
    input wire rfa_rpl_ready,
    output wire [66:0] rqt_rpl_op,
    output wire rqt_cancel_p1,

    // p2 searches
    input wire rfa_qry_valid_p2,
    /* verilator lint_off UNUSEDSIGNAL */
    // the searches answer every op type alike
    input wire [3:0] rfa_qry_type_p2,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [41:0] rfa_qry_addr_p2,
    output wire [7:0] rqt_pin_mask_p2,
    output wire [7:0] rqt_learn_mask_p2,
    output wire rqt_line_busy_p2,
    output wire rqt_region_busy_p2,

    // wake events
    output wire rqt_wake_valid,
    output wire [1:0] rqt_wake_bank,
    output wire [7:0] rqt_wake_set,
    input wire biv_slot_freed,
    input wire rfa_rsv_wake_valid,
    input wire [1:0] rfa_rsv_wake_bank,
    input wire [7:0] rfa_rsv_wake_set,
    input wire rfa_rsv_wake_rd,
    input wire [6:0] rfa_rsv_wake_id,

    // filter results
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    input wire [6:0] rfa_res_id,
    input wire [41:0] rfa_res_addr,
    input wire [1:0] rfa_res_soc,
    input wire rfa_res_hit,
    input wire [2:0] rfa_res_way,
    input wire rfa_res_retry,
    input wire rfa_res_park_slot,
    input wire rfa_res_wake,
    input wire [3:0] rfa_res_sset,
    input wire [1:0] rfa_res_rstate,
    input wire [3:0] rfa_res_rshr,
    input wire rfa_res_epoch,

    // messages
    output wire rqt_req_valid,
    input wire lnk_req_ready,
    input wire [7:0] lnk_req_room,
    output wire rqt_err_valid,
    output wire [3:0] rqt_err_code,
    output wire [31:0] rqt_err_info,
    output wire [79:0] rqt_req_msg,
    output wire [1:0] rqt_req_dst,
    output wire rqt_rsp_valid,
    input wire lnk_rqt_rsp_ready,
    output wire [79:0] rqt_rsp_msg,
    output wire [1:0] rqt_rsp_dst,
    output wire [511:0] rqt_rsp_data,
    input wire lnk_rqt_valid,
    output wire rqt_in_ready,
    input wire [79:0] lnk_rqt_msg,
    input wire [1:0] lnk_rqt_src,
    input wire [511:0] lnk_rqt_data,

    // writeback search
    input wire snp_wbq_valid,
    output wire rqt_wbq_ready,
    input wire [41:0] snp_wbq_addr,
    input wire [5:0] snp_wbq_id,
    output wire rqt_wbq_valid,
    output wire [5:0] rqt_wbq_id,
    output wire rqt_wbq_hit,
    output wire [511:0] rqt_wbq_data,

    // back-invalidation writebacks
    input wire biv_rsv_valid,
    output wire rqt_rsv_ready,
    input wire [41:0] biv_rsv_addr,
    output wire [6:0] rqt_rsv_id,
    input wire biv_fin_valid,
    input wire [6:0] biv_fin_id,
    input wire biv_fin_dirty,
    input wire [511:0] biv_fin_data,

    // status
    output wire [1:0] rqt_epoch_active,
    output wire rqt_read_active
);

  `include "aeg_defs.vh"

  localparam N = AEG_RQT_N;
  localparam ID_W = AEG_RQT_W;
  localparam ROWS = AEG_RQT_ROWS;
  localparam LINE_W = AEG_LINE_W;
  localparam SOCKS = AEG_SOCKS;
  localparam REGION_LSB = AEG_LA_BANK_LSB;
  localparam BANKSET_W = AEG_BANK_W + AEG_SET_W;

  localparam [1:0] KIND_RD = 2'd0;
  localparam [1:0] KIND_WB = 2'd1;
  localparam [1:0] KIND_BV = 2'd2;

  // home socket from pa[s+1:s], which is line address bit s-6
  localparam [5:0] LINE_SHIFT = 6'd6;

  function [1:0] home_of;
    input [LINE_W-1:0] addr;
    input [5:0] shift;
    input [7:0] map;
    reg [1:0] sel;
    integer k;
    begin
      sel = 2'd0;
      for (k = 0; k < LINE_W - 1; k = k + 1) begin
        if (k[5:0] == shift - LINE_SHIFT) begin
          sel = addr[k+:2];
        end
      end
      home_of = map[{sel, 1'b0}+:2];
    end
  endfunction

  function [N-1:0] decode;
    input [ID_W-1:0] id;
    begin
      decode = {{(N - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  // tracker fields, flattened
  wire [N-1:0] trk_vld;
  wire [N*2-1:0] trk_kind;
  wire [N-1:0] trk_own;
  wire [N*LINE_W-1:0] trk_addr;
  wire [N*2-1:0] trk_home;
  wire [N-1:0] trk_fresh;
  wire [N-1:0] trk_looked;
  wire [N-1:0] trk_filled;
  wire [N-1:0] trk_learn;
  wire [N*AEG_WAY_W-1:0] trk_way;
  wire [N*SOCKS-1:0] trk_sset;
  wire [N*SOCKS-1:0] trk_mpres;
  wire [N*SOCKS-1:0] trk_obs_next;
  wire [N-1:0] trk_fix;
  wire [N*AEG_HOM_W-1:0] trk_hid;
  wire [N*2-1:0] trk_gst;
  wire [N-1:0] trk_replay;
  wire [N-1:0] trk_given;
  wire [N-1:0] trk_dirty;
  wire [N-1:0] trk_dok;
  wire [N-1:0] trk_mark;
  wire [N-1:0] trk_epoch;
  wire [N-1:0] trk_wbreq;

  wire [N-1:0] in_line;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] in_offer;
  wire [N-1:0] in_pipe;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] in_mrgw;
  wire [N-1:0] in_wake;
  wire [N-1:0] in_send;
  wire [N-1:0] in_unsent;
  wire [N-1:0] in_comp;
  wire [N-1:0] in_fill;
  wire [N-1:0] in_ack;
  wire [N-1:0] in_mrg;
  wire [N-1:0] in_fixpend;
  wire [N-1:0] fixpend_next;
  wire [N-1:0] in_done;
  wire [N-1:0] in_wbd;
  wire [N-1:0] in_wbdw;
  wire [N-1:0] in_bivw;
  wire [N-1:0] is_rd;
  wire [N-1:0] is_wb;
  wire [N-1:0] is_bv;

  wire init = rfa_init_done;

  // allocation and pool reserves
  wire hold_busy;
  wire rd_acc;
  wire wb_acc;
  wire [ID_W-1:0] rd_id;
  wire [ID_W-1:0] wb_id;
  wire [N-1:0] alloc_rd;
  wire [N-1:0] alloc_wb;
  wire [N-1:0] alloc_bv;
  wire done_any;
  wire [N-1:0] ec_retire;
  wire [N-1:0] wbd_retire;
  wire [N-1:0] fin_clean;
  wire fresh_rd_q;
  wire fresh_wb_q;
  wire fresh_bv_q;
  wire [ID_W-1:0] fresh_rd_id_q;
  wire [ID_W-1:0] fresh_wb_id_q;
  wire [ID_W-1:0] fresh_bv_id_q;
  wire [N-1:0] fresh_rd_oh_q;
  wire [N-1:0] fresh_wb_oh_q;
  wire [N-1:0] fresh_bv_oh_q;
  wire [LINE_W-1:0] fresh_rd_addr_q;
  wire [LINE_W-1:0] fresh_wb_addr_q;
  wire [LINE_W-1:0] fresh_bv_addr_q;

  aeg_rqt_pool #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .CNT_W(8),
      .WB_RSV(AEG_RQT_WB_RSV),
      .BV_RSV(AEG_RQT_BIV_RSV)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .cfg_req_enable(cfg_req_enable),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_addr(llc_req_addr),
      .llc_wb_valid(llc_wb_valid),
      .llc_wb_ready(llc_wb_ready),
      .llc_wb_addr(llc_wb_addr),
      .biv_rsv_valid(biv_rsv_valid),
      .rqt_rsv_ready(rqt_rsv_ready),
      .biv_rsv_addr(biv_rsv_addr),
      .hold_busy(hold_busy),
      .trk_vld(trk_vld),
      .rd_acc(rd_acc),
      .wb_acc(wb_acc),
      .rd_id(rd_id),
      .wb_id(wb_id),
      .bv_id(rqt_rsv_id),
      .alloc_rd(alloc_rd),
      .alloc_wb(alloc_wb),
      .alloc_bv(alloc_bv),
      .rd_done(done_any),
      .wb_done(|ec_retire),
      .wb_data_done(|(wbd_retire & is_wb)),
      .bv_done(|fin_clean),
      .bv_data_done(|(wbd_retire & is_bv)),
      .fresh_rd_q(fresh_rd_q),
      .fresh_wb_q(fresh_wb_q),
      .fresh_bv_q(fresh_bv_q),
      .fresh_rd_id_q(fresh_rd_id_q),
      .fresh_wb_id_q(fresh_wb_id_q),
      .fresh_bv_id_q(fresh_bv_id_q),
      .fresh_rd_oh_q(fresh_rd_oh_q),
      .fresh_wb_oh_q(fresh_wb_oh_q),
      .fresh_bv_oh_q(fresh_bv_oh_q),
      .fresh_rd_addr_q(fresh_rd_addr_q),
      .fresh_wb_addr_q(fresh_wb_addr_q),
      .fresh_bv_addr_q(fresh_bv_addr_q)
  );

  wire [N-1:0] retire_vec;
  wire [N-1:0] dep_any;
  wire [N-1:0] cam_rd;
  wire [N-1:0] cam_wb;
  wire [N-1:0] cam_bv;

  // same-cycle order: eviction, then reservation, then read
  wire [N-1:0] older = trk_vld & ~retire_vec;
  wire [N-1:0] deps_wb = cam_wb & older & ~fresh_wb_oh_q & ~fresh_bv_oh_q & ~fresh_rd_oh_q;
  wire [N-1:0] deps_bv = cam_bv & older & ~fresh_bv_oh_q & ~fresh_rd_oh_q;
  wire [N-1:0] deps_rd = cam_rd & older & ~fresh_rd_oh_q;

  aeg_rqt_dep #(
      .N(N),
      .W(ID_W)
  ) u_dep (
      .clk(clk),
      .rst_n(rst_n),
      .row_write({fresh_rd_q, fresh_bv_q, fresh_wb_q}),
      .row_id({fresh_rd_id_q, fresh_bv_id_q, fresh_wb_id_q}),
      .row_deps({deps_rd, deps_bv, deps_wb}),
      .retire(retire_vec),
      .dep_any(dep_any)
  );

  // speculative lookup is cancelled in p1 while an older tracker of its line remains
  wire req_fire;
  wire [ID_W-1:0] req_fire_id;
  reg req_p1_q;
  reg [ID_W-1:0] req_p1_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_p1_q <= 1'b0;
      req_p1_id_q <= {ID_W{1'b0}};
    end else begin
      req_p1_q <= req_fire;
      req_p1_id_q <= req_fire_id;
    end
  end

  wire [ROWS-1:0] dep_rows = {{(ROWS - N) {1'b0}}, dep_any};
  assign rqt_cancel_p1 = req_p1_q && dep_rows[req_p1_id_q];
  wire [N-1:0] cancel_oh = rqt_cancel_p1 ? decode(req_p1_id_q) : {N{1'b0}};

  // filter results
  wire res_ours = rfa_res_valid && ((rfa_res_type == AEG_OP_RD_SHARED) ||
      (rfa_res_type == AEG_OP_RD_OWN) || (rfa_res_type == AEG_OP_EVICT_CLEAN) ||
      (rfa_res_type == AEG_OP_WB_DIRTY) || (rfa_res_type == AEG_OP_MERGE));
  wire res_read = (rfa_res_type == AEG_OP_RD_SHARED) || (rfa_res_type == AEG_OP_RD_OWN);
  wire res_wait = rfa_res_retry || rfa_res_park_slot;
  wire res_send = res_ours && res_read && !res_wait;
  wire [N-1:0] res_oh = res_ours ? decode(rfa_res_id) : {N{1'b0}};

  wire snp_res = rfa_res_valid && ((rfa_res_type == AEG_OP_SNP_SHARED) ||
      (rfa_res_type == AEG_OP_SNP_INV)) && (rfa_res_soc != socket_id);
  wire [SOCKS-1:0] snp_soc_oh = {{(SOCKS - 1) {1'b0}}, 1'b1} << rfa_res_soc;

  // line and region searches
  wire [N-1:0] res_region;
  wire [N-1:0] wake_set_hit;
  wire [N-1:0] wbq_line;

  wire wake_valid_q;
  wire [BANKSET_W-1:0] wake_bankset_q;
  wire [BANKSET_W-1:0] rsv_wake_bankset = {rfa_rsv_wake_set, rfa_rsv_wake_bank};

  aeg_rqt_cam #(
      .N(N),
      .LINE_W(LINE_W),
      .REGION_LSB(REGION_LSB),
      .BANKSET_W(BANKSET_W),
      .WAYS(AEG_WAYS),
      .WAY_W(AEG_WAY_W)
  ) u_cam (
      .trk_addr(trk_addr),
      .trk_vld(trk_vld),
      .trk_looked(trk_looked),
      .trk_filled(trk_filled),
      .trk_learn(trk_learn),
      .trk_way(trk_way),
      .fresh_rd_addr(fresh_rd_addr_q),
      .fresh_wb_addr(fresh_wb_addr_q),
      .fresh_bv_addr(fresh_bv_addr_q),
      .cam_rd(cam_rd),
      .cam_wb(cam_wb),
      .cam_bv(cam_bv),
      .qry_valid(rfa_qry_valid_p2),
      .qry_addr(rfa_qry_addr_p2),
      .pin_mask(rqt_pin_mask_p2),
      .learn_mask(rqt_learn_mask_p2),
      .line_busy(rqt_line_busy_p2),
      .region_busy(rqt_region_busy_p2),
      .res_region_addr(rfa_res_addr[LINE_W-1:REGION_LSB]),
      .res_region(res_region),
      .wake_valid(wake_valid_q),
      .wake_bankset(wake_bankset_q),
      .wake_set_hit(wake_set_hit),
      .wbq_addr(snp_wbq_addr),
      .wbq_line(wbq_line)
  );

  // replay marks and observed sockets, taken at the snoop's result
  wire [N-1:0] snp_region = snp_res ? (trk_vld & is_rd & res_region) : {N{1'b0}};
  wire [N-1:0] sset_has_soc;
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_soc
      assign sset_has_soc[i] = |(trk_sset[i*SOCKS+:SOCKS] & snp_soc_oh);
    end
  endgenerate
  wire [N-1:0] mark_set = snp_region & trk_looked & in_unsent & ~sset_has_soc;

  // a late snoop forces its socket into requests that looked up behind a merge
  wire [N-1:0] fix_region = in_fixpend & res_region;
  reg [SOCKS-1:0] fix_socks;
  integer f;
  always @(*) begin
    fix_socks = {SOCKS{1'b0}};
    for (f = 0; f < N; f = f + 1) begin
      if (fix_region[f]) begin
        fix_socks = fix_socks | trk_sset[f*SOCKS+:SOCKS];
      end
    end
  end
  wire [SOCKS-1:0] res_sset = rfa_res_sset | fix_socks;

  // any correction pending, registered from the trackers' next states
  reg fixpend_any_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixpend_any_q <= 1'b0;
    end else begin
      fixpend_any_q <= |fixpend_next;
    end
  end

  // the direct request path is closed while a correction is pending, to keep the
  // region search off the path into the home
  wire res_direct = res_send && !fixpend_any_q;

  // park wake-ups, a passed reservation wakes its new holder alone
  wire tick;
  wire [N-1:0] rsv_wake_trk = (rfa_rsv_wake_valid && rfa_rsv_wake_rd) ? decode(rfa_rsv_wake_id) :
      {N{1'b0}};
  wire res_wake_now = rfa_res_wake || biv_slot_freed ||
      (wake_valid_q && (wake_bankset_q == rfa_res_addr[REGION_LSB+:BANKSET_W])) ||
      (rfa_rsv_wake_valid && (rsv_wake_bankset == rfa_res_addr[REGION_LSB+:BANKSET_W]));


  // completions and writeback grants
  wire [ID_W-1:0] in_rid;
  wire [AEG_HOM_W-1:0] in_hid;
  wire [SOCKS-1:0] in_set;
  wire [1:0] in_st;
  wire [N-1:0] cd_keep;
  wire [N-1:0] cd_drop;
  wire [N-1:0] wg_oh;

  aeg_rqt_rx #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .MSG_W(AEG_MSG_W),
      .SOCKS(SOCKS),
      .HID_W(AEG_HOM_W),
      .ERR_W(AEG_ERR_W)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .lnk_rqt_valid(lnk_rqt_valid),
      .rqt_in_ready(rqt_in_ready),
      .lnk_rqt_msg(lnk_rqt_msg),
      .lnk_rqt_src(lnk_rqt_src),
      .trk_addr(trk_addr),
      .in_comp(in_comp),
      .is_rd(is_rd),
      .trk_mark(trk_mark),
      .mark_set(mark_set),
      .in_rid(in_rid),
      .in_hid(in_hid),
      .in_set(in_set),
      .in_st(in_st),
      .cd_keep(cd_keep),
      .cd_drop(cd_drop),
      .wg_oh(wg_oh),
      .rqt_err_valid(rqt_err_valid),
      .rqt_err_code(rqt_err_code),
      .rqt_err_info(rqt_err_info)
  );

  // back-invalidation outcomes and the writeback search
  wire fin_valid_q;
  wire [ID_W-1:0] fin_id_q;
  wire fin_dirty_q;
  wire [AEG_DATA_W-1:0] fin_data_q;
  wire [N-1:0] fin_dirty;
  wire wbq_push;
  wire [AEG_SNP_W-1:0] wbq_push_id;
  wire wbq_hit;
  wire [ID_W-1:0] wbq_row;
  wire [N-1:0] give_oh;

  aeg_rqt_wbs #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .DATA_W(AEG_DATA_W),
      .SNP_W(AEG_SNP_W)
  ) u_wbs (
      .clk(clk),
      .rst_n(rst_n),
      .biv_fin_valid(biv_fin_valid),
      .biv_fin_id(biv_fin_id),
      .biv_fin_dirty(biv_fin_dirty),
      .biv_fin_data(biv_fin_data),
      .in_bivw(in_bivw),
      .fin_valid_q(fin_valid_q),
      .fin_id_q(fin_id_q),
      .fin_dirty_q(fin_dirty_q),
      .fin_data_q(fin_data_q),
      .fin_dirty(fin_dirty),
      .fin_clean(fin_clean),
      .snp_wbq_valid(snp_wbq_valid),
      .rqt_wbq_ready(rqt_wbq_ready),
      .snp_wbq_addr(snp_wbq_addr),
      .wbq_line(wbq_line),
      .trk_vld(trk_vld),
      .trk_dirty(trk_dirty),
      .trk_given(trk_given),
      .snp_wbq_id(snp_wbq_id),
      .wb_acc(wb_acc),
      .wb_id(wb_id),
      .llc_wb_dirty(llc_wb_opc == AEG_LLC_WB_DIRTY),
      .llc_wb_addr(llc_wb_addr),
      .wbq_push(wbq_push),
      .wbq_push_id(wbq_push_id),
      .wbq_hit(wbq_hit),
      .wbq_row(wbq_row),
      .give_oh(give_oh)
  );

  // line buffers
  wire [N-1:0] fill_load;
  wire [N-1:0] rsp_load;
  wire fill_read;
  wire [ID_W-1:0] fill_row;
  wire [AEG_DATA_W-1:0] fill_rdata;
  wire [AEG_DATA_W-1:0] wb_rdata;
  wire wb_written;
  wire [ID_W-1:0] wb_written_row;
  wire rsp_port_ok;
  wire rsp_read;
  wire [ID_W-1:0] rsp_row;
  wire [N-1:0] wbd_data = in_wbd & ~trk_given & trk_dok;

  aeg_rqt_lbuf #(
      .N(N),
      .ROWS(AEG_RQT_ROWS),
      .ROW_W(ID_W),
      .DATA_W(AEG_DATA_W),
      .SNP_W(AEG_SNP_W)
  ) u_lbuf (
      .clk(clk),
      .rst_n(rst_n),
      .cd_write(|cd_keep),
      .cd_row(in_rid),
      .cd_data(lnk_rqt_data),
      .fill_read(fill_read),
      .fill_row(fill_row),
      .fill_rdata(fill_rdata),
      .fin_write(fin_valid_q && fin_dirty_q),
      .fin_row(fin_id_q),
      .fin_data(fin_data_q),
      .llc_write(wb_acc && (llc_wb_opc == AEG_LLC_WB_DIRTY)),
      .llc_row(wb_id),
      .llc_data(llc_wb_data),
      .hold_busy(hold_busy),
      .wb_written(wb_written),
      .wb_written_row(wb_written_row),
      .data_ok(trk_dok),
      .rsp_read(rsp_read),
      .rsp_row(rsp_row),
      .rsp_port_ok(rsp_port_ok),
      .wb_rdata(wb_rdata),
      .wbq_push(wbq_push),
      .wbq_push_id(wbq_push_id),
      .wbq_push_hit(wbq_hit),
      .wbq_push_row(wbq_row),
      .wbq_ready(rqt_wbq_ready),
      .wbq_out_valid(rqt_wbq_valid),
      .wbq_out_id(rqt_wbq_id),
      .wbq_out_hit(rqt_wbq_hit),
      .wbq_out_data(rqt_wbq_data)
  );

  wire [N-1:0] dok_set = wb_written ? decode(wb_written_row) : {N{1'b0}};

  // filter op channels
  wire [N-1:0] req_cand = in_line & ~trk_fresh & ~dep_any & ~is_bv;
  wire [N-1:0] req_offer;
  wire req_offer_go;
  wire spec_offer;
  wire [N-1:0] rpl_load;
  wire rpl_fire;
  wire [ID_W-1:0] rpl_fire_id;
  wire [N-1:0] mrg_load;

  aeg_rqt_ops #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .SOCKS(SOCKS),
      .OP_W(AEG_OP_W)
  ) u_ops (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .trk_addr(trk_addr),
      .trk_kind(trk_kind),
      .trk_own(trk_own),
      .trk_sset(trk_sset),
      .trk_mpres(trk_mpres),
      .trk_obs(trk_obs_next),
      .trk_fix(trk_fix),
      .req_cand(req_cand),
      .spec_rd_valid(rd_acc),
      .spec_rd_id(rd_id),
      .spec_rd_own(llc_req_opc == AEG_LLC_RD_OWN),
      .spec_rd_addr(llc_req_addr),
      .spec_wb_valid(wb_acc),
      .spec_wb_id(wb_id),
      .spec_wb_dirty(llc_wb_opc == AEG_LLC_WB_DIRTY),
      .spec_wb_addr(llc_wb_addr),
      .req_valid(rqt_req_op_valid),
      .req_ready(rfa_req_op_ready),
      .req_op(rqt_req_op),
      .req_offer(req_offer),
      .req_offer_go(req_offer_go),
      .spec_offer(spec_offer),
      .req_fire(req_fire),
      .req_fire_id(req_fire_id),
      .rpl_cand(in_wake),
      .rpl_valid(rqt_rpl_valid),
      .rpl_ready(rfa_rpl_ready),
      .rpl_op(rqt_rpl_op),
      .rpl_load(rpl_load),
      .rpl_fire(rpl_fire),
      .rpl_fire_id(rpl_fire_id),
      .mrg_cand(in_mrg),
      .mrg_valid(rqt_mrg_valid),
      .mrg_ready(rfa_mrg_ready),
      .mrg_op(rqt_mrg_op),
      .mrg_load(mrg_load)
  );

  wire [N-1:0] req_fire_oh = req_fire ? decode(req_fire_id) : {N{1'b0}};
  wire [N-1:0] rpl_fire_oh = rpl_fire ? decode(rpl_fire_id) : {N{1'b0}};

  // outgoing messages and fills
  wire [N-1:0] send_load;
  wire res_offered;
  wire send_fire;
  wire [ID_W-1:0] send_fire_id;
  wire rsp_fire;
  wire [ID_W-1:0] rsp_fire_id;
  wire fill_fire;
  wire [ID_W-1:0] fill_fire_id;
  wire [N-1:0] rsp_cand = in_ack | (in_wbd & trk_given) | wbd_data;

  aeg_rqt_tx #(
      .N(N),
      .ROWS(ROWS),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .SOCKS(SOCKS),
      .MSG_W(AEG_MSG_W),
      .DATA_W(AEG_DATA_W)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .trk_addr(trk_addr),
      .trk_home(trk_home),
      .trk_wb(trk_wbreq),
      .trk_own(trk_own),
      .trk_sset(trk_sset),
      .trk_replay(trk_replay),
      .trk_hid(trk_hid),
      .trk_gst(trk_gst),
      .trk_given(trk_given),
      .send_cand(in_send),
      .req_room(lnk_req_room),
      .res_send(res_direct),
      .res_id(rfa_res_id),
      .res_own(rfa_res_type == AEG_OP_RD_OWN),
      .res_addr(rfa_res_addr),
      .res_sset(rfa_res_sset),
      .req_valid(rqt_req_valid),
      .req_ready(lnk_req_ready),
      .req_msg(rqt_req_msg),
      .req_dst(rqt_req_dst),
      .send_load(send_load),
      .res_offered(res_offered),
      .send_fire(send_fire),
      .send_fire_id(send_fire_id),
      .rsp_cand(rsp_cand),
      .rsp_is_wbd(in_wbd),
      .rsp_port_ok(rsp_port_ok),
      .rsp_read(rsp_read),
      .rsp_row(rsp_row),
      .wb_rdata(wb_rdata),
      .rsp_valid(rqt_rsp_valid),
      .rsp_ready(lnk_rqt_rsp_ready),
      .rsp_msg(rqt_rsp_msg),
      .rsp_dst(rqt_rsp_dst),
      .rsp_data(rqt_rsp_data),
      .rsp_load(rsp_load),
      .rsp_fire(rsp_fire),
      .rsp_fire_id(rsp_fire_id),
      .fill_cand(in_fill),
      .fill_read(fill_read),
      .fill_row(fill_row),
      .fill_rdata(fill_rdata),
      .fill_valid(llc_rsp_valid),
      .fill_ready(llc_rsp_ready),
      .fill_addr(llc_rsp_addr),
      .fill_state(llc_rsp_state),
      .fill_data(llc_rsp_data),
      .fill_load(fill_load),
      .fill_fire(fill_fire),
      .fill_fire_id(fill_fire_id)
  );

  wire [N-1:0] send_fire_oh = send_fire ? decode(send_fire_id) : {N{1'b0}};
  wire [N-1:0] rsp_fire_oh = rsp_fire ? decode(rsp_fire_id) : {N{1'b0}};
  wire [N-1:0] fill_fire_oh = fill_fire ? decode(fill_fire_id) : {N{1'b0}};

  // retirements and wake events
  wire [N-1:0] done_oh;

  aeg_rqt_wake #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(LINE_W),
      .REGION_LSB(REGION_LSB),
      .BANKSET_W(BANKSET_W),
      .TICK_W(7)
  ) u_wake (
      .clk(clk),
      .rst_n(rst_n),
      .in_done(in_done),
      .trk_addr(trk_addr),
      .done_any(done_any),
      .done_oh(done_oh),
      .wake_valid_q(wake_valid_q),
      .wake_bankset_q(wake_bankset_q),
      .tick(tick)
  );

  assign rqt_wake_valid = wake_valid_q;
  assign rqt_wake_bank  = wake_bankset_q[AEG_BANK_W-1:0];
  assign rqt_wake_set   = wake_bankset_q[AEG_BANK_W+:AEG_SET_W];

  wire ec_res = res_ours && (rfa_res_type == AEG_OP_EVICT_CLEAN);
  assign ec_retire  = ec_res ? res_oh : {N{1'b0}};
  assign wbd_retire = rsp_fire_oh & in_wbdw;
  assign retire_vec = done_oh | ec_retire | wbd_retire | fin_clean;

  // home socket of each source, stored at acceptance
  wire [1:0] rd_home = home_of(llc_req_addr, cfg_home_shift, cfg_home_map);
  wire [1:0] wb_home = home_of(llc_wb_addr, cfg_home_shift, cfg_home_map);
  wire [1:0] bv_home = home_of(biv_rsv_addr, cfg_home_shift, cfg_home_map);

  wire [SOCKS-1:0] bcast = cfg_members & ~({{(SOCKS - 1) {1'b0}}, 1'b1} << socket_id);
  wire res_merge = res_ours && (rfa_res_type == AEG_OP_MERGE);
  wire [AEG_RST_W-1:0] res_rstate = rfa_res_rstate;
  wire res_learn = !rfa_res_hit || (res_rstate == AEG_RS_UNK) || (res_rstate == AEG_RS_INV);

  // trackers
  generate
    for (i = 0; i < N; i = i + 1) begin : g_trk
      aeg_rqt_trk #(
          .LINE_W(LINE_W),
          .SOCKS (SOCKS),
          .WAY_W (AEG_WAY_W),
          .HID_W (AEG_HOM_W)
      ) u_trk (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_rd(alloc_rd[i]),
          .alloc_wb(alloc_wb[i]),
          .alloc_bv(alloc_bv[i]),
          .req_own(llc_req_opc == AEG_LLC_RD_OWN),
          .req_addr(llc_req_addr),
          .wb_dirty(llc_wb_opc == AEG_LLC_WB_DIRTY),
          .wb_addr(llc_wb_addr),
          .rsv_addr(biv_rsv_addr),
          .req_home(rd_home),
          .wb_home(wb_home),
          .rsv_home(bv_home),
          .cfg_epoch(cfg_epoch),
          .retire(retire_vec[i]),
          .dep_any(dep_any[i]),
          .offer(req_offer[i]),
          .offer_go(req_offer_go),
          .new_rd_offer(spec_offer),
          .new_wb_offer(spec_offer && !rd_acc),
          .req_fire(req_fire_oh[i]),
          .cancel(cancel_oh[i]),
          .rpl_load(rpl_load[i]),
          .rpl_fire(rpl_fire_oh[i]),
          .res(res_oh[i]),
          .res_read(res_read),
          .res_wait(res_wait),
          .res_park_slot(rfa_res_park_slot),
          .res_wake_now(res_wake_now),
          .res_way(rfa_res_way),
          .res_sset(res_sset),
          .res_learn(res_learn),
          .res_rshr(rfa_res_rshr),
          .res_epoch(rfa_res_epoch),
          .res_merge(res_merge),
          .res_offered(res_offered),
          .tick(tick),
          .slot_freed(biv_slot_freed),
          .wake_hit(wake_set_hit[i] || rsv_wake_trk[i]),
          .send_load(send_load[i]),
          .send_fire(send_fire_oh[i]),
          .cd_keep(cd_keep[i]),
          .cd_drop(cd_drop[i]),
          .wb_go(wg_oh[i]),
          .in_hid(in_hid),
          .in_set(in_set),
          .in_st(in_st),
          .fill_load(fill_load[i]),
          .fill_fire(fill_fire_oh[i]),
          .rsp_load(rsp_load[i]),
          .rsp_fire(rsp_fire_oh[i]),
          .mrg_load(mrg_load[i]),
          .bcast(bcast),
          .mark_set(mark_set[i]),
          .obs_set(snp_region[i]),
          .snp_soc(snp_soc_oh),
          .fin_dirty(fin_dirty[i]),
          .give(give_oh[i]),
          .dok_set(dok_set[i]),
          .vld_q(trk_vld[i]),
          .in_line(in_line[i]),
          .in_offer(in_offer[i]),
          .in_pipe(in_pipe[i]),
          .in_wake(in_wake[i]),
          .in_send(in_send[i]),
          .in_unsent(in_unsent[i]),
          .in_comp(in_comp[i]),
          .in_fill(in_fill[i]),
          .in_ack(in_ack[i]),
          .in_mrg(in_mrg[i]),
          .in_mrgw(in_mrgw[i]),
          .in_done(in_done[i]),
          .in_wbd(in_wbd[i]),
          .in_wbdw(in_wbdw[i]),
          .in_bivw(in_bivw[i]),
          .kind_q(trk_kind[i*2+:2]),
          .own_q(trk_own[i]),
          .addr_q(trk_addr[i*LINE_W+:LINE_W]),
          .home_q(trk_home[i*2+:2]),
          .fresh_q(trk_fresh[i]),
          .looked_q(trk_looked[i]),
          .filled_q(trk_filled[i]),
          .learn_q(trk_learn[i]),
          .way_q(trk_way[i*AEG_WAY_W+:AEG_WAY_W]),
          .sset_q(trk_sset[i*SOCKS+:SOCKS]),
          .mpres_q(trk_mpres[i*SOCKS+:SOCKS]),
          .obs_next(trk_obs_next[i*SOCKS+:SOCKS]),
          .fix_q(trk_fix[i]),
          .fixpend_next(fixpend_next[i]),
          .hid_q(trk_hid[i*AEG_HOM_W+:AEG_HOM_W]),
          .gst_q(trk_gst[i*2+:2]),
          .replay_q(trk_replay[i]),
          .given_q(trk_given[i]),
          .dirty_q(trk_dirty[i]),
          .dok_q(trk_dok[i]),
          .mark_q(trk_mark[i]),
          .epoch_q(trk_epoch[i])
      );

      assign is_rd[i] = trk_vld[i] && (trk_kind[i*2+:2] == KIND_RD);
      assign is_wb[i] = trk_vld[i] && (trk_kind[i*2+:2] == KIND_WB);
      assign is_bv[i] = trk_vld[i] && (trk_kind[i*2+:2] == KIND_BV);
      assign trk_wbreq[i] = (trk_kind[i*2+:2] != KIND_RD);
      assign in_fixpend[i] = trk_fix[i] && (in_mrg[i] || in_mrgw[i]);
    end
  endgenerate

  assign rqt_read_active = |(trk_vld & is_rd);
  assign rqt_epoch_active[0] = |(trk_vld & ~trk_epoch);
  assign rqt_epoch_active[1] = |(trk_vld & trk_epoch);

endmodule
