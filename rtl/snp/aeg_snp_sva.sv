module aeg_snp_sva (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // the design's asynchronous reset also disables the assertions
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic rfa_init_done,

    input logic [3:0] snp_in_ready,
    input logic accept,
    input logic [47:0] alloc_hot_q,
    input logic [5:0] alloc_id_q,
    input logic [3:0] in_opc,

    input logic snp_op_valid,
    input logic rfa_snp_op_ready,
    input logic [66:0] snp_op,

    input logic llc_snp_valid,
    input logic llc_snp_ready,
    input logic [1:0] llc_snp_opc,
    input logic [41:0] llc_snp_addr,
    input logic [8:0] llc_snp_tag,
    input logic llc_snp_rsp_valid,
    input logic llc_snp_rsp_ready,
    input logic [8:0] llc_snp_rsp_tag,
    input logic snp_binv_ready,

    input logic snp_rsp_valid,
    input logic lnk_snp_rsp_ready,
    input logic [79:0] snp_rsp_msg,
    input logic [1:0] snp_rsp_dst,
    input logic [511:0] snp_rsp_data,

    input logic snp_wbq_valid,
    input logic rqt_wbq_ready,
    input logic [41:0] snp_wbq_addr,
    input logic [5:0] snp_wbq_id,
    input logic rqt_wbq_valid,
    input logic [5:0] rqt_wbq_id,
    input logic rqt_wbq_hit,

    input logic rsp_valid_q,
    input logic rsp_take,
    input logic [8:0] rsp_tag_q,

    input logic res_snoop,
    input logic [5:0] res_id,
    input logic wbq_hit_write,
    input logic rsp_snoop,
    input logic rsp_dirty,
    input logic [5:0] out_id,
    input logic [1:0] out_count_q,
    input logic out_push,
    input logic line_read,
    input logic free_valid_q,
    input logic [5:0] free_id_q,
    input logic [2:0] trk_state_q[0:47],
    input logic [1:0] trk_found_q[0:47],
    input logic [6:0] op_q_count,
    input logic [6:0] llc_q_count,
    input logic [6:0] rsp_q_count
);

  // shared definitions, each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] TRK_LOOKUP = 3'd1;
  localparam [2:0] TRK_LLC = 3'd3;
  localparam [2:0] TRK_WBQ = 3'd5;
  localparam [2:0] TRK_RSP = 3'd6;

  wire [AEG_OPT_W-1:0] op_type = snp_op[AEG_OP_TYPE_LSB+:AEG_OPT_W];
  wire [5:0] rsp_id = llc_snp_rsp_tag[5:0];

  // nothing accepted before the filter walk ends
  a_init_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rfa_init_done |-> (snp_in_ready == 4'b0) && !llc_snp_rsp_ready && !snp_binv_ready);

  // one snoop taken per cycle
  a_in_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_in_ready & (snp_in_ready - 4'd1)) == 4'b0);

  // the registered pick names one free tracker, by number and one-hot alike
  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (trk_state_q[alloc_id_q] == 3'd0) && (alloc_hot_q == (48'd1 << alloc_id_q)));

  a_in_opc :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (in_opc == AEG_MSG_SNP_SHARED) || (in_opc == AEG_MSG_SNP_INV));

  // handshakes hold until taken
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_op_valid && !rfa_snp_op_ready |=> snp_op_valid && $stable(
      snp_op
  ));

  a_op_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_op_valid |-> (op_type == AEG_OP_SNP_SHARED) || (op_type == AEG_OP_SNP_INV));

  a_llc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_snp_valid && !llc_snp_ready |=> llc_snp_valid && $stable(
      llc_snp_opc
  ) && $stable(
      llc_snp_addr
  ) && $stable(
      llc_snp_tag
  ));

  a_llc_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_snp_valid |-> llc_snp_tag[8] == (llc_snp_opc == AEG_LLC_BACK_INV));

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && !lnk_snp_rsp_ready |=> snp_rsp_valid && $stable(
      snp_rsp_msg
  ) && $stable(
      snp_rsp_dst
  ) && $stable(
      snp_rsp_data
  ));

  a_wbq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_wbq_valid && !rqt_wbq_ready |=> snp_wbq_valid && $stable(
      snp_wbq_addr
  ) && $stable(
      snp_wbq_id
  ));

  // trackers see each event in the state that expects it
  a_res_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_snoop |-> trk_state_q[res_id] == TRK_LOOKUP);

  a_llc_rsp_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      llc_snp_rsp_valid && llc_snp_rsp_ready && !llc_snp_rsp_tag[8] |->
      (llc_snp_rsp_tag[7:6] == 2'b0) && (trk_state_q[rsp_id] == TRK_LLC));

  // the response stage holds its answer until it is used
  a_rsp_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_q && !rsp_take |=> rsp_valid_q && $stable(
      rsp_tag_q
  ));

  a_rsp_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_q && !rsp_take |-> !llc_snp_rsp_ready);

  a_rsp_stage_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_snoop |-> trk_state_q[rsp_tag_q[5:0]] == TRK_LLC);

  a_wbq_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_wbq_valid |-> trk_state_q[rqt_wbq_id] == TRK_WBQ);

  a_out_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid |-> trk_state_q[out_id] == TRK_RSP);

  // at most one dirty source per snoop
  a_one_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rqt_wbq_valid && rqt_wbq_hit |-> trk_found_q[rqt_wbq_id] != AEG_ST_M);

  a_line_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(wbq_hit_write && rsp_snoop && rsp_dirty));

  // response skid
  a_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= 2'd2);

  a_skid_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_count_q < 2'd2);

  a_skid_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snp_rsp_valid == (out_count_q != 2'd0));

  a_skid_line_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && !lnk_snp_rsp_ready |-> !line_read);

  a_skid_free_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid_q |-> trk_state_q[free_id_q] == TRK_RSP);

  a_skid_free_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rsp_valid && lnk_snp_rsp_ready |=> free_valid_q && free_id_q == $past(
      out_id
  ));

  // queues never exceed the tracker count
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_q_count <= 7'd48) && (llc_q_count <= 7'd48) && (rsp_q_count <= 7'd48));

endmodule

bind aeg_snp aeg_snp_sva u_sva (.*);
