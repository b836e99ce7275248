module aeg_rqt_sva (
    input wire clk,
    // the disable condition samples the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wire rfa_init_done,
    input wire llc_req_ready,
    input wire llc_wb_ready,
    input wire rqt_in_ready,
    input wire llc_rsp_valid,
    input wire llc_rsp_ready,
    input wire [41:0] llc_rsp_addr,
    input wire [1:0] llc_rsp_state,
    input wire [511:0] llc_rsp_data,
    input wire rqt_req_valid,
    input wire lnk_req_ready,
    input wire [79:0] rqt_req_msg,
    input wire [1:0] rqt_req_dst,
    input wire rqt_rsp_valid,
    input wire lnk_rqt_rsp_ready,
    input wire [79:0] rqt_rsp_msg,
    input wire [1:0] rqt_rsp_dst,
    input wire [511:0] rqt_rsp_data,
    input wire rqt_req_op_valid,
    input wire rfa_req_op_ready,
    input wire [66:0] rqt_req_op,
    input wire rqt_rpl_valid,
    input wire rfa_rpl_ready,
    input wire [66:0] rqt_rpl_op,
    input wire rqt_mrg_valid,
    input wire rfa_mrg_ready,
    input wire [66:0] rqt_mrg_op,
    input wire lnk_rqt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the checks read the opcode, line and tracker fields only
    input wire [79:0] lnk_rqt_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] lnk_rqt_src,
    input wire rqt_err_valid,
    input wire [3:0] rqt_err_code,
    input wire [31:0] rqt_err_info,
    input wire [95:0] cd_keep,
    input wire [95:0] cd_drop,
    input wire [95:0] wg_oh,
    input wire [95:0] in_offer,
    input wire biv_fin_valid,
    input wire [6:0] biv_fin_id,
    input wire fin_valid_q,
    input wire [6:0] fin_id_q,
    input wire [95:0] is_rd,
    input wire [95:0] is_wb,
    input wire [95:0] is_bv,
    input wire [95:0] in_pipe,
    input wire [95:0] in_mrgw,
    input wire [95:0] in_comp,
    input wire [95:0] in_bivw,
    input wire [95:0] cancel_oh,
    input wire [95*42+41:0] trk_addr,
    input wire [7:0] cnt_rd_q,
    input wire [7:0] cnt_wb_q,
    input wire [7:0] cnt_bv_q,
    input wire [7:0] free_cnt,
    input wire [7:0] wb_need,
    input wire [7:0] bv_need,
    input wire [2:0] room_q,
    input wire [2:0] room_now,
    input wire fixpend_any_q,
    input wire [95:0] in_fixpend,
    input wire [7:0] rqt_pin_mask_p2,
    input wire [7:0] rqt_learn_mask_p2
);

  localparam N = 96;
  localparam LINE_W = 42;
  localparam [3:0] MSG_COMP_DATA = 4'd9;
  localparam [3:0] MSG_WB_GO = 4'd7;

  // nothing is taken before the filter is initialized
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rfa_init_done |-> !llc_req_ready && !llc_wb_ready && !rqt_in_ready);

  // handshakes hold until taken
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_rsp_valid && !llc_rsp_ready |=> llc_rsp_valid && $stable(
      llc_rsp_addr
  ) && $stable(
      llc_rsp_state
  ) && $stable(
      llc_rsp_data
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_req_valid && !lnk_req_ready |=> rqt_req_valid && $stable(
      rqt_req_msg
  ) && $stable(
      rqt_req_dst
  ));

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_rsp_valid && !lnk_rqt_rsp_ready |=> rqt_rsp_valid && $stable(
      rqt_rsp_msg
  ) && $stable(
      rqt_rsp_dst
  ) && $stable(
      rqt_rsp_data
  ));

  a_req_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_req_op_valid && !rfa_req_op_ready |=> rqt_req_op_valid && $stable(
      rqt_req_op
  ));

  a_rpl_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_rpl_valid && !rfa_rpl_ready |=> rqt_rpl_valid && $stable(
      rqt_rpl_op
  ));

  a_mrg_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_mrg_valid && !rfa_mrg_ready |=> rqt_mrg_valid && $stable(
      rqt_mrg_op
  ));

  // a completion or grant that its tracker does not wait for, or names another line, is
  // reported and changes nothing
  localparam [3:0] ERR_UNEXPECTED = 4'd2;
  wire [3:0] in_opc = lnk_rqt_msg[4:1];
  wire [6:0] in_rid = lnk_rqt_msg[53:47];
  wire [127:0] comp_rows = {32'd0, in_comp};
  wire [127:0] rd_rows = {32'd0, is_rd};
  wire in_taken = lnk_rqt_valid && rqt_in_ready;
  wire [128*42-1:0] addr_rows = {{(32 * 42) {1'b0}}, trk_addr};
  wire in_waited = comp_rows[in_rid] && ((in_opc == MSG_COMP_DATA) == rd_rows[in_rid]) &&
      (addr_rows[in_rid*42+:42] == lnk_rqt_msg[46:5]);
  wire in_unexpected = in_taken && ((in_opc == MSG_COMP_DATA) || (in_opc == MSG_WB_GO)) &&
      !in_waited;
  wire [31:0] in_info = {lnk_rqt_msg[26:5], ERR_UNEXPECTED, in_opc, lnk_rqt_src};

  a_unexpected_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_unexpected |=> rqt_err_valid && (rqt_err_code == ERR_UNEXPECTED) &&
      (rqt_err_info == $past(
      in_info
  )));

  a_unexpected_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_unexpected |-> (cd_keep == 96'd0) && (cd_drop == 96'd0) && (wg_oh == 96'd0));

  a_error_only_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n) !in_unexpected |=> !rqt_err_valid);

  // a lookup is offered only for a tracker that waits for it
  wire [  6:0] op_id = rqt_req_op[52:46];
  wire [127:0] offer_rows = {32'd0, in_offer};

  a_req_op_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rqt_req_op_valid |-> offer_rows[op_id]);

  // a back-invalidation outcome is taken the cycle after it is presented
  a_fin_expected :
  assert property (@(posedge clk) disable iff (!rst_n) biv_fin_valid |-> in_bivw[biv_fin_id]);

  a_fin_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid_q |-> in_bivw[fin_id_q]);

  // reserves and counts
  a_reserves :
  assert property (@(posedge clk) disable iff (!rst_n) free_cnt >= wb_need + bv_need);

  // registered room never exceeds the room of the current counts
  a_room_safe :
  assert property (@(posedge clk) disable iff (!rst_n) (room_q & ~room_now) == 3'b000);

  // the registered correction flag matches the trackers
  a_fixpend :
  assert property (@(posedge clk) disable iff (!rst_n) fixpend_any_q == (|in_fixpend));

  integer k;
  reg [7:0] pop_rd;
  reg [7:0] pop_wb;
  reg [7:0] pop_bv;
  always @(*) begin
    pop_rd = 8'd0;
    pop_wb = 8'd0;
    pop_bv = 8'd0;
    for (k = 0; k < N; k = k + 1) begin
      pop_rd = pop_rd + {7'd0, is_rd[k]};
      pop_wb = pop_wb + {7'd0, is_wb[k]};
      pop_bv = pop_bv + {7'd0, is_bv[k]};
    end
  end

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop_rd == cnt_rd_q) && (pop_wb == cnt_wb_q) && (pop_bv == cnt_bv_q));

  // one line never has two trackers in the pipeline
  wire [N-1:0] busy = (in_pipe | in_mrgw) & ~cancel_oh;
  integer m;
  integer n;
  reg line_twice;
  always @(*) begin
    line_twice = 1'b0;
    for (m = 0; m < N; m = m + 1) begin
      for (n = m + 1; n < N; n = n + 1) begin
        if (busy[m] && busy[n] && (trk_addr[m*LINE_W+:LINE_W] == trk_addr[n*LINE_W+:LINE_W])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_line_once_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  // a learning way is a pinned way
  a_learn_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rqt_learn_mask_p2 & ~rqt_pin_mask_p2) == 8'd0);


  // a tracker is never freed while its request may still leave or its
  // completion may still arrive, so its id is not reused under a message
  a_retire_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (aeg_rqt.retire_vec & aeg_rqt.in_unsent) == '0);

endmodule

bind aeg_rqt aeg_rqt_sva u_sva (
    .cnt_rd_q(u_pool.cnt_rd_q),
    .cnt_wb_q(u_pool.cnt_wb_q),
    .cnt_bv_q(u_pool.cnt_bv_q),
    .free_cnt(u_pool.free_cnt),
    .wb_need (u_pool.wb_need),
    .bv_need (u_pool.bv_need),
    .room_q  (u_pool.room_q),
    .room_now(u_pool.room_now),
    .*
);
