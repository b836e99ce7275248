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
    input wire [95:0] in_line,
    input wire [95:0] in_fill,
    input wire fill_pick_load,
    input wire [95:0] fill_pick_oh,
    input wire fgrant_valid_q,
    input wire [95:0] fgrant_q,
    input wire fskid_valid_q,
    input wire fpick_open,
    input wire [6:0] fpick_id_q,
    input wire [6:0] fskid_id_q,
    input wire [95:0] in_wake,
    input wire req_pick_load,
    input wire [95:0] req_pick_oh,
    input wire pick_cand,
    input wire cgrant_open,
    input wire cgrant_valid_q,
    input wire [95:0] cgrant_q,
    input wire cskid_valid_q,
    input wire [95:0] cskid_q,
    input wire [95:0] in_mrg,
    input wire rpl_pick_load,
    input wire [95:0] rpl_pick_oh,
    input wire rgrant_valid_q,
    input wire [95:0] rgrant_q,
    input wire rskid_valid_q,
    input wire [6:0] rskid_id_q,
    input wire [6:0] rpl_id_q,
    input wire mrg_pick_load,
    input wire [95:0] mrg_pick_oh,
    input wire mgrant_valid_q,
    input wire [95:0] mgrant_q,
    input wire mskid_valid_q,
    input wire [66:0] mskid_op_q,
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

  // grants of the cycle before, by tracker number
  reg [127:0] cgrant_was;
  reg [127:0] rgrant_was;
  reg [127:0] mgrant_was;
  reg [127:0] fgrant_was;
  always @(posedge clk) begin
    fgrant_was <= {32'd0, fgrant_q};
    cgrant_was <= {32'd0, cgrant_q};
    rgrant_was <= {32'd0, rgrant_q};
    mgrant_was <= {32'd0, mgrant_q};
  end

  // lookup grants. a grant names one tracker that still waits in its line state and is
  // not picked again, the skid register is held until the front opens and then moves
  // into it, and the front grant goes into the op register in its order
  a_req_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) cgrant_valid_q |-> $onehot(cgrant_q));

  a_req_skid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) cskid_valid_q |-> cgrant_valid_q && $onehot(
      cskid_q
  ) && ((cskid_q & cgrant_q) == 96'd0));

  a_req_grant_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cgrant_valid_q |-> (cgrant_q & ~in_line) == 96'd0);

  a_req_skid_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cskid_valid_q |-> (cskid_q & ~in_line) == 96'd0);

  a_req_pick_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_pick_load |-> ((req_pick_oh & ~in_line) == 96'd0) &&
      !(cgrant_valid_q && ((req_pick_oh & cgrant_q) != 96'd0)) &&
      !(cskid_valid_q && ((req_pick_oh & cskid_q) != 96'd0)));

  a_req_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cgrant_valid_q && !cgrant_open |=> cgrant_valid_q && $stable(
      cgrant_q
  ));

  a_req_skid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cskid_valid_q && !cgrant_open |=> cskid_valid_q && $stable(
      cskid_q
  ));

  a_req_skid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      cskid_valid_q && cgrant_open |=> cgrant_valid_q && (cgrant_q == $past(
      cskid_q
  )));

  a_req_grant_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_cand |=> rqt_req_op_valid && cgrant_was[op_id]);

  // re-entry and merge grants. a grant names one tracker that still waits in its bid
  // state and is not picked again, it is held until it moves, it moves into the op
  // register or the skid register, and the skid register goes out before it
  wire rpl_free = !rqt_rpl_valid || rfa_rpl_ready;
  wire rgrant_move = rgrant_valid_q && !rskid_valid_q;
  wire mrg_free = !rqt_mrg_valid || rfa_mrg_ready;
  wire mgrant_move = mgrant_valid_q && !mskid_valid_q;
  wire [6:0] mrg_op_id = rqt_mrg_op[52:46];
  wire [6:0] mskid_id = mskid_op_q[52:46];

  a_rpl_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rgrant_valid_q |-> $onehot(rgrant_q));

  a_rpl_grant_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgrant_valid_q |-> (rgrant_q & ~in_wake) == 96'd0);

  a_rpl_pick_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_pick_load |-> ((rpl_pick_oh & ~in_wake) == 96'd0) &&
      !(rgrant_valid_q && ((rpl_pick_oh & rgrant_q) != 96'd0)));

  a_rpl_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgrant_valid_q && !rgrant_move |=> rgrant_valid_q && $stable(
      rgrant_q
  ));

  a_rpl_grant_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgrant_move && rpl_free |=> rqt_rpl_valid && rgrant_was[rpl_id_q]);

  a_rpl_grant_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgrant_move && !rpl_free |=> rskid_valid_q && rgrant_was[rskid_id_q]);

  a_rpl_skid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rskid_valid_q && !rpl_free |=> rskid_valid_q && $stable(
      rskid_id_q
  ));

  a_rpl_skid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rskid_valid_q && rpl_free |=> rqt_rpl_valid && (rpl_id_q == $past(
      rskid_id_q
  )));

  a_rpl_op_names :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_rpl_valid |-> (rqt_rpl_op[52:46] == rpl_id_q));

  a_mrg_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) mgrant_valid_q |-> $onehot(mgrant_q));

  a_mrg_grant_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgrant_valid_q |-> (mgrant_q & ~in_mrg) == 96'd0);

  a_mrg_pick_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_pick_load |-> ((mrg_pick_oh & ~in_mrg) == 96'd0) &&
      !(mgrant_valid_q && ((mrg_pick_oh & mgrant_q) != 96'd0)));

  a_mrg_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgrant_valid_q && !mgrant_move |=> mgrant_valid_q && $stable(
      mgrant_q
  ));

  a_mrg_grant_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgrant_move && mrg_free |=> rqt_mrg_valid && mgrant_was[mrg_op_id]);

  a_mrg_grant_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgrant_move && !mrg_free |=> mskid_valid_q && mgrant_was[mskid_id]);

  a_mrg_skid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mskid_valid_q && !mrg_free |=> mskid_valid_q && $stable(
      mskid_op_q
  ));

  a_mrg_skid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mskid_valid_q && mrg_free |=> rqt_mrg_valid && (rqt_mrg_op == $past(
      mskid_op_q
  )));

  // fill grants, as the merge grants, moving into the pick register or its skid
  wire fgrant_move = fgrant_valid_q && !fskid_valid_q;

  a_fill_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) fgrant_valid_q |-> $onehot(fgrant_q));

  a_fill_grant_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      fgrant_valid_q |-> (fgrant_q & ~in_fill) == 96'd0);

  a_fill_pick_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_pick_load |-> ((fill_pick_oh & ~in_fill) == 96'd0) &&
      !(fgrant_valid_q && ((fill_pick_oh & fgrant_q) != 96'd0)));

  a_fill_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fgrant_valid_q && !fgrant_move |=> fgrant_valid_q && $stable(
      fgrant_q
  ));

  a_fill_grant_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      fgrant_move && fpick_open |=> fgrant_was[fpick_id_q]);

  a_fill_grant_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fgrant_move && !fpick_open |=> fskid_valid_q && fgrant_was[fskid_id_q]);

  // a merge on the channel belongs to a tracker that waits for its result
  a_mrg_op_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rqt_mrg_valid |-> in_mrgw[mrg_op_id]);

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
    .wb_need(u_pool.wb_need),
    .bv_need(u_pool.bv_need),
    .room_q(u_pool.room_q),
    .room_now(u_pool.room_now),
    .fill_pick_load(u_tx.fill_pick_load),
    .fill_pick_oh(u_tx.fill_pick_oh),
    .fgrant_valid_q(u_tx.fgrant_valid_q),
    .fgrant_q(u_tx.fgrant_q),
    .fskid_valid_q(u_tx.fskid_valid_q),
    .fpick_open(u_tx.fpick_open),
    .fpick_id_q(u_tx.fpick_id_q),
    .fskid_id_q(u_tx.fskid_id_q),
    .req_pick_load(u_ops.req_pick_load),
    .req_pick_oh(u_ops.req_pick_oh),
    .pick_cand(u_ops.pick_cand),
    .cgrant_open(u_ops.cgrant_open),
    .cgrant_valid_q(u_ops.cgrant_valid_q),
    .cgrant_q(u_ops.cgrant_q),
    .cskid_valid_q(u_ops.cskid_valid_q),
    .cskid_q(u_ops.cskid_q),
    .rpl_pick_load(u_ops.rpl_pick_load),
    .rpl_pick_oh(u_ops.rpl_pick_oh),
    .rgrant_valid_q(u_ops.rgrant_valid_q),
    .rgrant_q(u_ops.rgrant_q),
    .rskid_valid_q(u_ops.rskid_valid_q),
    .rskid_id_q(u_ops.rskid_id_q),
    .rpl_id_q(u_ops.rpl_id_q),
    .mrg_pick_load(u_ops.mrg_pick_load),
    .mrg_pick_oh(u_ops.mrg_pick_oh),
    .mgrant_valid_q(u_ops.mgrant_valid_q),
    .mgrant_q(u_ops.mgrant_q),
    .mskid_valid_q(u_ops.mskid_valid_q),
    .mskid_op_q(u_ops.mskid_op_q),
    .*
);
