  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic llc_req_ready;
  logic llc_wb_ready;
  logic rqt_rsv_ready;
  logic rd_acc;
  logic wb_acc;
  logic [ID_W-1:0] rd_id;
  logic [ID_W-1:0] wb_id;
  logic [ID_W-1:0] bv_id;
  logic [N-1:0] alloc_rd;
  logic [N-1:0] alloc_wb;
  logic [N-1:0] alloc_bv;

  // trackers: valid from the cycle after allocation until the cycle after retirement
  logic [N-1:0] trk_vld;
  logic [N-1:0] is_rd;
  logic [N-1:0] is_wb;
  logic [N-1:0] is_bv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_vld <= '0;
      is_rd <= '0;
      is_wb <= '0;
      is_bv <= '0;
    end else begin
      trk_vld <= (trk_vld & ~retire & ~retire_data) | alloc_rd | alloc_wb | alloc_bv;
      is_rd <= (is_rd & ~alloc_wb & ~alloc_bv) | alloc_rd;
      is_wb <= (is_wb & ~alloc_rd & ~alloc_bv) | alloc_wb;
      is_bv <= (is_bv & ~alloc_rd & ~alloc_wb) | alloc_bv;
    end
  end

  // a read retires on one path, a writeback or a back-invalidation on one of
  // two, each path one tracker per cycle
  wire [N-1:0] rd_ret = retire & is_rd;
  wire [N-1:0] wb_ret = retire & is_wb;
  wire [N-1:0] wb_ret_data = retire_data & is_wb;
  wire [N-1:0] bv_ret = retire & is_bv;
  wire [N-1:0] bv_ret_data = retire_data & is_bv;

  always @* begin
    if (rst_n) begin
      assume (((retire | retire_data) & ~trk_vld) == '0);
      assume ((retire & retire_data) == '0);
      assume ((rd_ret & (rd_ret - 1'b1)) == '0);
      assume ((wb_ret & (wb_ret - 1'b1)) == '0);
      assume ((wb_ret_data & (wb_ret_data - 1'b1)) == '0);
      assume ((bv_ret & (bv_ret - 1'b1)) == '0);
      assume ((bv_ret_data & (bv_ret_data - 1'b1)) == '0);
      assume ((retire_data & is_rd) == '0);
    end
  end

  logic fresh_rd_q, fresh_wb_q, fresh_bv_q;
  logic [ID_W-1:0] fresh_rd_id_q, fresh_wb_id_q, fresh_bv_id_q;
  logic [N-1:0] fresh_rd_oh_q, fresh_wb_oh_q, fresh_bv_oh_q;
  logic [1:0] fresh_rd_addr_q, fresh_wb_addr_q, fresh_bv_addr_q;

  aeg_rqt_pool #(
      .N(N),
      .ID_W(ID_W),
      .LINE_W(2),
      .CNT_W(CNT_W),
      .WB_RSV(WB_RSV),
      .BV_RSV(BV_RSV)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .cfg_req_enable(cfg_req_enable),
      .llc_req_valid(llc_req_valid),
      .llc_req_ready(llc_req_ready),
      .llc_req_addr(2'd0),
      .llc_wb_valid(llc_wb_valid),
      .llc_wb_ready(llc_wb_ready),
      .llc_wb_addr(2'd0),
      .biv_rsv_valid(biv_rsv_valid),
      .rqt_rsv_ready(rqt_rsv_ready),
      .biv_rsv_addr(2'd0),
      .hold_busy(hold_busy),
      .trk_vld(trk_vld),
      .rd_acc(rd_acc),
      .wb_acc(wb_acc),
      .rd_id(rd_id),
      .wb_id(wb_id),
      .bv_id(bv_id),
      .alloc_rd(alloc_rd),
      .alloc_wb(alloc_wb),
      .alloc_bv(alloc_bv),
      .rd_done(rd_ret != '0),
      .wb_done(wb_ret != '0),
      .wb_data_done(wb_ret_data != '0),
      .bv_done(bv_ret != '0),
      .bv_data_done(bv_ret_data != '0),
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
