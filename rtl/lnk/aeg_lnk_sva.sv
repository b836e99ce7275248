module aeg_lnk_sva (
    input wire clk,
    input wire rst_n,
    input wire rfa_init_done,
    input wire [1:0] socket_id,
    input wire rqt_req_valid,
    input wire lnk_req_ready,
    input wire [79:0] rqt_req_msg,
    input wire [1:0] rqt_req_dst,
    input wire [7:0] lnk_req_room,
    input wire [2:0] lnk_tx_valid,
    input wire [2:0] lnk_tx_ready,
    input wire [767:0] lnk_tx_flit,
    input wire [2:0] lnk_rx_ready,
    input wire lnk_rqt_valid,
    input wire rqt_in_ready,
    input wire [79:0] lnk_rqt_msg,
    input wire [1:0] lnk_rqt_src,
    input wire [511:0] lnk_rqt_data,
    input wire [3:0] lnk_hom_rd_valid,
    input wire [3:0] hom_rd_ready,
    input wire [319:0] lnk_hom_rd_msg,
    input wire [3:0] lnk_hom_wb_valid,
    input wire [3:0] hom_wb_ready,
    input wire [319:0] lnk_hom_wb_msg,
    input wire lnk_hom_valid,
    input wire hom_in_ready,
    input wire [79:0] lnk_hom_msg,
    input wire [1:0] lnk_hom_src,
    input wire [511:0] lnk_hom_data,
    input wire [3:0] lnk_snp_valid,
    input wire [3:0] snp_in_ready,
    input wire [319:0] lnk_snp_msg,
    input wire lnk_err_valid,
    input wire [3:0] lnk_err_code,
    input wire [2:0] lnk_port_up
);

  localparam PORTS = 3;
  localparam SOCKETS = 4;
  localparam MSG_W = 80;
  localparam FLIT_W = 256;
  localparam ERR_CODES = 4;
  localparam [3:0] WB_REQ = 4'd2;

  // checks start once reset has been asserted, because the state before the first reset is
  // arbitrary and the synchronized reset can read high then
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  wire off = !rst_n || !armed;

  // nothing moves before the filter walk ends
  a_rx_ready_init :
  assert property (@(posedge clk) disable iff (off) !rfa_init_done |-> lnk_rx_ready == 3'b000);
  a_tx_idle_init :
  assert property (@(posedge clk) disable iff (off) !rfa_init_done |-> lnk_tx_valid == 3'b000);
  a_up_init :
  assert property (@(posedge clk) disable iff (off) !rfa_init_done |-> lnk_port_up == 3'b000);

  // error reports
  a_err_code :
  assert property (@(posedge clk) disable iff (off) lnk_err_valid |-> lnk_err_code < ERR_CODES);

  // merged response channels hold until taken
  a_hom_hold :
  assert property (@(posedge clk) disable iff (off) lnk_hom_valid && !hom_in_ready |=>
      lnk_hom_valid && $stable(
      lnk_hom_msg
  ) && $stable(
      lnk_hom_src
  ) && $stable(
      lnk_hom_data
  ));
  a_rqt_hold :
  assert property (@(posedge clk) disable iff (off) lnk_rqt_valid && !rqt_in_ready |=>
      lnk_rqt_valid && $stable(
      lnk_rqt_msg
  ) && $stable(
      lnk_rqt_src
  ) && $stable(
      lnk_rqt_data
  ));
  a_hom_vld :
  assert property (@(posedge clk) disable iff (off) lnk_hom_valid |-> lnk_hom_msg[0]);
  a_rqt_vld :
  assert property (@(posedge clk) disable iff (off) lnk_rqt_valid |-> lnk_rqt_msg[0]);

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      a_tx_hold :
      assert property (@(posedge clk) disable iff (off)
          lnk_tx_valid[p] && !lnk_tx_ready[p] |=>
          lnk_tx_valid[p] && $stable(
          lnk_tx_flit[p*FLIT_W+:FLIT_W]
      ));
      a_up_stays :
      assert property (@(posedge clk) disable iff (off) lnk_port_up[p] |=> lnk_port_up[p]);
    end
  endgenerate

  // queue bounds inside each port, read by hierarchical name from the bound scope
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_queue
      a_rsp_msgs :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.count_q <= 3'd4);
      a_rsp_lines :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.lines_q <= 2'd3);
      a_rsp_push_room :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.push_valid |->
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.msg_room);
      a_rsp_fill_line :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.fill_valid |->
          aeg_lnk.g_port[p].u_rx.u_rsp_queue.lines_q != 2'd0);
      a_tx_skid_behind :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_tx.skid_valid_q |-> lnk_tx_valid[p]);
      a_tx_credit_free :
      assert property (@(posedge clk) disable iff (off)
          aeg_lnk.g_port[p].u_tx.credit_q[0] >= {3'd0, aeg_lnk.g_port[p].u_tx.take_q[0]});
    end
  endgenerate

  genvar s;

  // request room: every room bit promises acceptance and holds until its request is taken. a
  // reinitialized port never lowers room here, because staging queues are not flushed.
  wire req_is_wb = rqt_req_msg[4:1] == WB_REQ;
  wire req_take = rqt_req_valid && lnk_req_ready;

  generate
    for (s = 0; s < SOCKETS; s = s + 1) begin : g_room
      a_rd_room_accept :
      assert property (@(posedge clk) disable iff (off)
          lnk_req_room[s] && rqt_req_valid && (rqt_req_dst == s) && !req_is_wb |->
          lnk_req_ready);
      a_wb_room_accept :
      assert property (@(posedge clk) disable iff (off)
          lnk_req_room[SOCKETS+s] && rqt_req_valid && (rqt_req_dst == s) && req_is_wb |->
          lnk_req_ready);
      a_rd_room_holds :
      assert property (@(posedge clk) disable iff (off)
          lnk_req_room[s] && !(req_take && (rqt_req_dst == s) && !req_is_wb) |=>
          lnk_req_room[s]);
      a_wb_room_holds :
      assert property (@(posedge clk) disable iff (off)
          lnk_req_room[SOCKETS+s] && !(req_take && (rqt_req_dst == s) && req_is_wb) |=>
          lnk_req_room[SOCKETS+s]);
    end
  endgenerate

  // local request queues
  // a model queue per class holds every local request taken from the requester, and the home
  // must receive them in that order, whether they pass the queue or wait in it
  logic [MSG_W-1:0] local_order[2][$];
  wire [1:0] local_take = {
    req_take && (rqt_req_dst == socket_id) && req_is_wb,
    req_take && (rqt_req_dst == socket_id) && !req_is_wb
  };
  wire [1:0] local_home_take = {
    lnk_hom_wb_valid[socket_id] && hom_wb_ready[socket_id],
    lnk_hom_rd_valid[socket_id] && hom_rd_ready[socket_id]
  };
  wire [MSG_W-1:0] local_home_msg[2];

  assign local_home_msg[0] = lnk_hom_rd_msg[socket_id*MSG_W+:MSG_W];
  assign local_home_msg[1] = lnk_hom_wb_msg[socket_id*MSG_W+:MSG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_order[0].delete();
      local_order[1].delete();
    end else if (armed) begin
      for (int c = 0; c < 2; c++) begin
        if (local_take[c]) local_order[c].push_back(rqt_req_msg);
        if (local_home_take[c]) begin
          a_local_order :
          assert (local_order[c].size() > 0 && local_order[c][0] == local_home_msg[c])
          else $error("local %s request to the home out of order", c ? "writeback" : "read");
          if (local_order[c].size() > 0) void'(local_order[c].pop_front());
        end
      end
    end
  end

  // local queue bookkeeping, reads then writebacks
  localparam LOCAL_DEPTH = 5;
  localparam LOCAL_COUNT_W = 4;
  wire [1:0] local_push = {aeg_lnk.u_local_wb.push, aeg_lnk.u_local_rd.push};
  wire [1:0] local_pop = {aeg_lnk.u_local_wb.pop, aeg_lnk.u_local_rd.pop};
  wire [LOCAL_COUNT_W-1:0] local_count[2];

  wire [LOCAL_DEPTH-1:0] local_write_hot[2];
  wire [LOCAL_DEPTH-1:0] local_read_hot[2];

  assign local_count[0] = aeg_lnk.u_local_rd.count_q;
  assign local_count[1] = aeg_lnk.u_local_wb.count_q;
  assign local_write_hot[0] = aeg_lnk.u_local_rd.write_hot_q;
  assign local_write_hot[1] = aeg_lnk.u_local_wb.write_hot_q;
  assign local_read_hot[0] = aeg_lnk.u_local_rd.read_hot_q;
  assign local_read_hot[1] = aeg_lnk.u_local_wb.read_hot_q;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_local
      a_push_room :
      assert property (@(posedge clk) disable iff (off)
          local_push[c] |-> local_count[c] != LOCAL_DEPTH);
      a_pop_filled :
      assert property (@(posedge clk) disable iff (off) local_pop[c] |-> local_count[c] != 0);
      a_count :
      assert property (@(posedge clk) disable iff (off) local_count[c] <= LOCAL_DEPTH);
      a_pointers :
      assert property (@(posedge clk) disable iff (off)
          $onehot(local_write_hot[c]) && $onehot(local_read_hot[c]));
    end
  endgenerate

  // queue heads by socket hold until taken
  generate
    for (s = 0; s < SOCKETS; s = s + 1) begin : g_socket
      a_rd_hold :
      assert property (@(posedge clk) disable iff (off)
          lnk_hom_rd_valid[s] && !hom_rd_ready[s] |=>
          lnk_hom_rd_valid[s] && $stable(
          lnk_hom_rd_msg[s*MSG_W+:MSG_W]
      ));
      a_wb_hold :
      assert property (@(posedge clk) disable iff (off)
          lnk_hom_wb_valid[s] && !hom_wb_ready[s] |=>
          lnk_hom_wb_valid[s] && $stable(
          lnk_hom_wb_msg[s*MSG_W+:MSG_W]
      ));
      a_snp_hold :
      assert property (@(posedge clk) disable iff (off)
          lnk_snp_valid[s] && !snp_in_ready[s] |=>
          lnk_snp_valid[s] && $stable(
          lnk_snp_msg[s*MSG_W+:MSG_W]
      ));
    end
  endgenerate

endmodule

bind aeg_lnk aeg_lnk_sva u_sva (.*);
