module aeg_perf_stop_mon (
    input logic clk,
    input logic rst_n,
    input logic [1:0] socket_id,
    input logic llc_req_valid,
    input logic llc_req_ready,
    input logic req_enable,
    input logic [95:0] is_rd,
    input logic [95:0] is_wb,
    input logic [95:0] is_bv,
    input logic [95:0] in_line,
    input logic [95:0] in_offer,
    input logic [95:0] in_pipe,
    input logic [95:0] in_wake,
    input logic [95:0] in_send,
    input logic [95:0] in_unsent,
    input logic [95:0] in_fill,
    input logic [95:0] in_ack,
    input logic [95:0] in_mrg,
    input logic [95:0] in_mrgw,
    input logic [95:0] in_done,
    input logic [47:0] snp_free,
    input logic [47:0] home_live,
    input logic [47:0] home_line_wait,
    input logic [47:0] home_ser,
    input logic [47:0] home_mem_back,
    input logic [191:0] home_todo,
    input logic [191:0] home_pend,
    input logic req_op_valid,
    input logic req_op_ready,
    input logic mrg_valid,
    input logic mrg_ready,
    input logic rpl_valid,
    input logic snp_op_valid,
    input logic swp_valid,
    input logic swp_ready,
    input logic apply_pending,
    input logic drained
);

  import aeg_perf_pkg::*;

  // sampled mid-cycle, so the test's posedge count of the same cycle sees it
  always @(negedge clk) begin
    int sums[STOP_ITEMS];
    logic [95:0] rd;
    if (!rst_n || !(llc_req_valid && !llc_req_ready)) begin
      stop_cycles_run[socket_id] = 0;
      for (int i = 0; i < STOP_ITEMS; i++) stop_sum_run[socket_id][i] = 0;
    end else begin
      rd = is_rd;
      sums[STOP_RD_LINE] = $countones(rd & in_line);
      sums[STOP_RD_OFFER] = $countones(rd & in_offer);
      sums[STOP_RD_PIPE] = $countones(rd & in_pipe);
      sums[STOP_RD_PARK] = $countones(rd & ~(in_line | in_offer | in_pipe | in_wake | in_unsent | in_fill |
                                             in_ack | in_mrg | in_mrgw | in_done));
      sums[STOP_RD_WAKE] = $countones(rd & in_wake);
      sums[STOP_RD_SEND] = $countones(rd & in_send);
      sums[STOP_RD_HOME] = $countones(rd & in_unsent & ~in_send);
      sums[STOP_SNP_BUSY] = $countones(~snp_free);
      sums[STOP_HOME_LIVE] = $countones(home_live);
      sums[STOP_HOME_LINE] = $countones(home_live & home_line_wait);
      sums[STOP_HOME_SNOOP] = 0;
      sums[STOP_HOME_UNSENT] = 0;
      for (int t = 0; t < 48; t++) begin
        if (home_ser[t] && (home_todo[t*4+:4] != 0 || home_pend[t*4+:4] != 0)) sums[STOP_HOME_SNOOP]++;
        if (home_ser[t] && home_todo[t*4+:4] != 0) sums[STOP_HOME_UNSENT]++;
      end
      sums[STOP_HOME_MEM] = $countones(home_ser & ~home_mem_back);
      sums[STOP_RD_FILL] = $countones(rd & (in_fill | in_ack));
      sums[STOP_RD_MERGE] = $countones(rd & (in_mrg | in_mrgw | in_done));
      sums[STOP_WB] = $countones(is_wb | is_bv);
      sums[STOP_REQ_OP_FULL] = (req_op_valid && !req_op_ready) ? 1 : 0;
      sums[STOP_MRG_WAIT] = (mrg_valid && !mrg_ready) ? 1 : 0;
      sums[STOP_RPL_WAIT] = rpl_valid ? 1 : 0;
      sums[STOP_SNP_WAIT] = snp_op_valid ? 1 : 0;
      sums[STOP_SWP_TAKEN] = (swp_valid && swp_ready) ? 1 : 0;
      sums[STOP_SWP_WAIT] = (swp_valid && !swp_ready) ? 1 : 0;
      sums[STOP_APPLY] = apply_pending ? 1 : 0;
      sums[STOP_DRAIN] = (apply_pending && !drained) ? 1 : 0;
      sums[STOP_REQ_OFF] = req_enable ? 0 : 1;
      stop_cycles_run[socket_id]++;
      for (int i = 0; i < STOP_ITEMS; i++) stop_sum_run[socket_id][i] += sums[i];
    end
  end

endmodule

bind aeg_top aeg_perf_stop_mon u_perf_stop_mon (
    .clk(clk),
    .rst_n(rst_n_sync),
    .socket_id(socket_id),
    .llc_req_valid(llc_req_valid),
    .llc_req_ready(llc_req_ready),
    .req_enable(cfg_req_enable),
    .is_rd(u_rqt.is_rd),
    .is_wb(u_rqt.is_wb),
    .is_bv(u_rqt.is_bv),
    .in_line(u_rqt.in_line),
    .in_offer(u_rqt.in_offer),
    .in_pipe(u_rqt.in_pipe),
    .in_wake(u_rqt.in_wake),
    .in_send(u_rqt.in_send),
    .in_unsent(u_rqt.in_unsent),
    .in_fill(u_rqt.in_fill),
    .in_ack(u_rqt.in_ack),
    .in_mrg(u_rqt.in_mrg),
    .in_mrgw(u_rqt.in_mrgw),
    .in_done(u_rqt.in_done),
    .snp_free(u_snp.trk_free),
    .home_live(u_hom.rd_live_q),
    .home_line_wait(u_hom.rd_wait_q),
    .home_ser(u_hom.rd_ser_q),
    .home_mem_back(u_hom.rd_mret_q),
    .home_todo(u_hom.rd_todo_flat),
    .home_pend(u_hom.rd_pend_flat),
    .req_op_valid(rqt_req_op_valid),
    .req_op_ready(rfa_req_op_ready),
    .mrg_valid(rqt_mrg_valid),
    .mrg_ready(rfa_mrg_ready),
    .rpl_valid(rqt_rpl_valid),
    .snp_op_valid(snp_op_valid),
    .swp_valid(biv_swp_valid),
    .swp_ready(rfa_swp_ready),
    .apply_pending(u_cfg.apply_pending_q),
    .drained(u_cfg.drained)
);
