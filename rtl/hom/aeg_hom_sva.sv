module aeg_hom_sva (
    input logic clk,
    input logic rst_n,
    input logic rfa_init_done,
    input logic up_q,

    input logic [3:0] lnk_hom_rd_valid,
    input logic [3:0] hom_rd_ready,
    input logic [3:0] lnk_hom_wb_valid,
    input logic [3:0] hom_wb_ready,
    input logic hom_in_ready,

    input logic [3:0] hom_snp_valid,
    input logic [3:0] lnk_snp_ready,
    input logic [319:0] hom_snp_msg,
    input logic hom_rsp_valid,
    input logic lnk_hom_rsp_ready,
    input logic [79:0] hom_rsp_msg,
    input logic [1:0] hom_rsp_dst,
    input logic [511:0] hom_rsp_data,
    input logic mem_req_valid,
    input logic mem_req_ready,
    input logic mem_req_write,
    input logic [41:0] mem_req_addr,
    input logic [5:0] mem_req_tag,
    input logic [511:0] mem_req_data,
    input logic mem_rsp_valid,
    input logic mem_rsp_ready,
    input logic [5:0] mem_rsp_tag,
    input logic mem_rsp_write,

    input logic in_snp,
    input logic in_snp_ok,
    input logic in_dirty,
    input logic in_ack,
    input logic in_ack_ok,
    input logic in_wbd,
    input logic in_wbd_ok,
    input logic hom_err_valid,
    input logic [3:0] hom_err_code,
    input logic [31:0] hom_err_info,
    input logic [5:0] in_hid,
    input logic [1:0] in_src_q,
    input logic [47:0] rd_live_q,
    input logic [47:0] rd_ser_q,
    input logic [47:0] rd_own,
    input logic [1:0] rd_soc_q[48],
    input logic [3:0] rd_sset_q[48],
    input logic [47:0] rd_done,
    input logic [47:0] rd_wait_q,
    input logic [47:0] rd_dirty_q,
    input logic [47:0] rd_mout_q,
    input logic [47:0] rd_mret_q,
    input logic [47:0] rd_disc_q,
    input logic buf_write,
    input logic [5:0] buf_waddr,
    input logic [3:0] rd_todo_q[48],
    input logic [3:0] rd_pend_q[48],
    input logic [5:0] rd_blt_q[48],
    input logic [15:0] wb_live_q,
    input logic [15:0] wb_wait_q,
    input logic [15:0] wb_gsel_q,
    input logic [15:0] wb_data_q,
    input logic [41:0] trk_addr_q[64],
    input logic [63:0] tag_busy,
    input logic [63:0] blt_valid_q,
    input logic [63:0] blt_done_q,
    input logic [63:0] blt_ack_q,
    input logic hom_ser_valid,
    input logic [41:0] hom_ser_addr,
    input logic go_load,
    input logic [3:0] go_wb,
    input logic rd_byp,
    input logic ser_any,
    input logic stg_valid_q,
    input logic stg_byp_q,
    input logic stg_byp,
    input logic [5:0] stg_trk_q,
    input logic comp_done_q,
    input logic [5:0] comp_blt_q
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = 48;
  localparam WB_N = 16;
  localparam BLT_N = 64;
  localparam SOCKS = 4;
  localparam MSG_W = 80;

  // a request takes its tracker, and a read its table entry, at the end of
  // the arrival stage, and counts here as holding both from that stage on
  logic [RD_N-1:0] rd_live_now;
  logic [RD_N-1:0] rd_wait_now;
  logic [BLT_N-1:0] blt_valid_now;
  logic [BLT_N-1:0] blt_tail_now;
  logic [WB_N-1:0] wb_live_now;
  logic [WB_N-1:0] wb_tail_now;

  always_comb begin
    rd_live_now = rd_live_q;
    rd_wait_now = rd_wait_q;
    if (stg_valid_q) begin
      rd_live_now[stg_trk_q] = 1'b1;
      rd_wait_now[stg_trk_q] = 1'b1;
    end
    blt_valid_now = blt_valid_q;
    blt_tail_now  = u_blt.tail_q[BLT_N-1:0];
    if (u_blt.new_valid_q) begin
      blt_valid_now[u_blt.new_idx_q] = 1'b1;
      blt_tail_now[u_blt.new_idx_q]  = 1'b1;
    end
    wb_live_now = wb_live_q;
    wb_tail_now = u_blt.tail_q[79:BLT_N];
    if (u_blt.wb_new_valid_q) begin
      wb_live_now[u_blt.wb_new_idx_q] = 1'b1;
      wb_tail_now[u_blt.wb_new_idx_q] = 1'b1;
    end
  end

  // holders of a line that no longer wait for it, a read that owned its
  // line on arrival still shows its arrival wait for two cycles
  logic [BLT_N-1:0] blt_waiting;
  logic [7:0] ser_owners;
  logic [7:0] go_owners;
  logic [41:0] go_addr;
  logic [41:0] blt_line[BLT_N];
  logic [41:0] wb_line[WB_N];

  always_comb begin
    blt_waiting = '0;
    for (int t = 0; t < RD_N; t++) begin
      if (rd_live_now[t] && rd_wait_now[t] && !(stg_valid_q && stg_byp && stg_trk_q == t) &&
          !(u_ser.res_valid_q && u_ser.res_own && u_ser.res_trk_q == t)) begin
        blt_waiting[(stg_valid_q && stg_trk_q == t) ? u_blt.new_idx_q : rd_blt_q[t]] = 1'b1;
      end
    end
    go_addr = trk_addr_q[{2'b11, go_wb}];
    ser_owners = '0;
    go_owners = '0;
    for (int b = 0; b < BLT_N; b++) begin
      blt_line[b] = (u_blt.new_valid_q && u_blt.new_idx_q == b) ? u_blt.new_addr_q : u_blt.blt_addr_q[b];
      if (blt_valid_now[b] && !blt_waiting[b]) begin
        if (blt_line[b] == hom_ser_addr) ser_owners++;
        if (blt_line[b] == go_addr) go_owners++;
      end
    end
    for (int w = 0; w < WB_N; w++) begin
      wb_line[w] = (u_blt.wb_new_valid_q && u_blt.wb_new_idx_q == w) ? u_blt.wb_new_addr_q : u_blt.wb_addr_q[w];
      if (wb_live_q[w] && !wb_wait_q[w]) begin
        if (trk_addr_q[RD_N+w] == hom_ser_addr) ser_owners++;
        if (trk_addr_q[RD_N+w] == go_addr) go_owners++;
      end
    end
  end

  // handshakes
  // copies of a read sent on each channel since its tracker took the line
  logic [SOCKS-1:0] snp_sent_q[RD_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < RD_N; t++) snp_sent_q[t] <= '0;
    end else begin
      for (int t = 0; t < RD_N; t++) begin
        if (rd_done[t]) snp_sent_q[t] <= '0;
      end
      for (int d = 0; d < SOCKS; d++) begin
        if (hom_snp_valid[d] && lnk_snp_ready[d]) begin
          snp_sent_q[hom_snp_msg[d*MSG_W+AEG_MSG_HID_LSB+:6]][d] <= 1'b1;
        end
      end
    end
  end

  // the properties name the ports themselves, because Verilator samples a
  // wire declared in the checker after the clock edge
  generate
    for (genvar d = 0; d < SOCKS; d++) begin : g_snp
      localparam int M = d * MSG_W;

      a_snp_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          hom_snp_valid[d] && !lnk_snp_ready[d] |=> hom_snp_valid[d] && $stable(
          hom_snp_msg[M+:MSG_W]
      ));

      // a copy names a serialized read that has d in its set and waits for it
      a_snp_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          hom_snp_valid[d] |-> hom_snp_msg[M+AEG_MSG_HID_LSB+:6] < 6'd48
          && rd_live_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]] && rd_ser_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]]
          && rd_sset_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]][d] && rd_pend_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]][d]
          && !rd_todo_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]][d]);

      a_snp_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          hom_snp_valid[d] |-> hom_snp_msg[M+AEG_MSG_VLD]
          && hom_snp_msg[M+AEG_MSG_ADDR_LSB+:42] == trk_addr_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]]
          && hom_snp_msg[M+AEG_MSG_SOC_LSB+:2] == rd_soc_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]]
          && hom_snp_msg[M+AEG_MSG_OPC_LSB+:4] ==
          (rd_own[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]] ? AEG_MSG_SNP_INV : AEG_MSG_SNP_SHARED));

      // each copy is sent once
      a_snp_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          hom_snp_valid[d] && lnk_snp_ready[d] |-> !snp_sent_q[hom_snp_msg[M+AEG_MSG_HID_LSB+:6]][d]);

      // the pick register holds a copy that is still to be sent
      a_snp_pick_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_msg.snp_pick_valid[d] |-> u_msg.snp_pick_trk_flat[d*6+:6] < 6'd48
          && rd_live_q[u_msg.snp_pick_trk_flat[d*6+:6]] && rd_ser_q[u_msg.snp_pick_trk_flat[d*6+:6]]
          && rd_pend_q[u_msg.snp_pick_trk_flat[d*6+:6]][d] && !snp_sent_q[u_msg.snp_pick_trk_flat[d*6+:6]][d]);

      a_snp_pick_hot :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_msg.snp_take_flat[d*RD_N+:RD_N] ==
          (u_msg.snp_pick_valid[d] ? (48'd1 << u_msg.snp_pick_trk_flat[d*6+:6]) : 48'd0));

      a_snp_skid :
      assert property (@(posedge clk) disable iff (!rst_n) u_msg.snp_skid_valid[d] |-> hom_snp_valid[d]);

      // a copy sent into a held output waits in the skid
      a_snp_skid_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_msg.snp_send[d] && hom_snp_valid[d] && !lnk_snp_ready[d] |=> u_msg.snp_skid_valid[d]);
    end
  endgenerate

  // a read leaves its tracker with every copy of its set sent exactly once
  generate
    for (genvar t = 0; t < RD_N; t++) begin : g_snp_all
      a_snp_all_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_done[t] && rd_ser_q[t] |-> snp_sent_q[t] == rd_sset_q[t]);
    end
  endgenerate

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hom_rsp_valid && !lnk_hom_rsp_ready |=> hom_rsp_valid && $stable(
      hom_rsp_msg
  ) && $stable(
      hom_rsp_dst
  ) && $stable(
      hom_rsp_data
  ));

  a_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      mem_req_write
  ) && $stable(
      mem_req_addr
  ) && $stable(
      mem_req_tag
  ));

  a_mem_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && mem_req_write && !mem_req_ready |=> $stable(
      mem_req_data
  ));

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rfa_init_done && up_q |-> hom_in_ready);

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rfa_init_done |-> hom_rd_ready == 4'd0 && hom_wb_ready == 4'd0 && !mem_rsp_ready && !hom_in_ready);

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((hom_rd_ready & ~lnk_hom_rd_valid) == 4'd0) && ((hom_wb_ready & ~lnk_hom_wb_valid) == 4'd0));

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      hom_rd_ready
  ) && $onehot0(
      hom_wb_ready
  ));

  // responses taken only where one is awaited
  a_snp_rsp_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_snp_ok |-> in_hid < 6'd48 && rd_pend_q[in_hid][in_src_q] && !rd_todo_q[in_hid][in_src_q]);

  a_one_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) in_dirty |-> !rd_dirty_q[in_hid]);

  a_ack_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ack_ok |-> blt_valid_q[in_hid] && blt_done_q[in_hid] && !blt_ack_q[in_hid]);

  a_wb_data_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_wbd_ok |-> in_hid >= 6'd48 && wb_gsel_q[in_hid[3:0]] && !wb_data_q[in_hid[3:0]]);

  a_done_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (blt_done_q & ~blt_valid_q) == '0);

  // every other response is dropped and reported once, in the next cycle
  logic in_unexpected;
  assign in_unexpected = (in_snp && !in_snp_ok) || (in_ack && !in_ack_ok) || (in_wbd && !in_wbd_ok);

  a_unexpected_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_unexpected |=> hom_err_valid && hom_err_code == 4'd2 && hom_err_info[9:6] == 4'd2);

  a_report_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) hom_err_valid |-> $past(in_unexpected));

  a_mem_rsp_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rsp_valid && mem_rsp_ready |-> tag_busy[mem_rsp_tag]
      && (mem_rsp_write || (mem_rsp_tag < 6'd48 && rd_mout_q[mem_rsp_tag])));

  a_mem_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && mem_req_ready |-> !tag_busy[mem_req_tag]);

  // one owner per line
  a_ser_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) hom_ser_valid |-> ser_owners == 8'd1);

  a_go_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) go_load |-> go_owners == 8'd1);

  a_one_ser :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_byp && ser_any));

  // source picks and the table search one cycle after arrival
  logic [79:0] rd_hit_ref;
  logic [79:0] wb_hit_ref;
  logic [79:0] hit_open_ref;

  // tails that the search of last cycle's arrivals clears at this edge
  logic [79:0] tail_clear;

  always_comb begin
    tail_clear = u_blt.stg_rd_hit | u_blt.stg_wb_hit;
    if (u_blt.stg_wb_same) tail_clear[u_blt.new_idx_q] = 1'b1;
    hit_open_ref = {wb_live_now, blt_valid_now} & {wb_tail_now, blt_tail_now} & ~tail_clear & ~u_blt.hld_release;
    for (int b = 0; b < BLT_N; b++) begin
      rd_hit_ref[b] = blt_line[b] == u_arv.rd_addr;
      wb_hit_ref[b] = blt_line[b] == u_arv.wb_addr;
    end
    for (int w = 0; w < WB_N; w++) begin
      rd_hit_ref[BLT_N+w] = wb_line[w] == u_arv.rd_addr;
      wb_hit_ref[BLT_N+w] = wb_line[w] == u_arv.wb_addr;
    end
    rd_hit_ref = rd_hit_ref & hit_open_ref;
    wb_hit_ref = wb_hit_ref & hit_open_ref;
  end

  a_one_rd_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hom_rd_ready));

  a_one_wb_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hom_wb_ready));

  a_rd_hit_of_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_arv.rd_take |=> u_blt.stg_rd_hit == $past(rd_hit_ref));

  a_wb_hit_of_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_arv.wb_take |=> u_blt.stg_wb_hit == $past(wb_hit_ref));

  a_wb_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> u_blt.stg_wb_same == $past(u_arv.rd_take && u_arv.wb_take && u_arv.rd_addr == u_arv.wb_addr));

  a_rd_stg_one_pred :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(u_blt.stg_rd_hit));

  a_byp_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_valid_q && stg_byp_q && u_ser.stg_hit != '0 |-> !hom_ser_valid ##2
      (!rd_mret_q[$past(stg_trk_q, 2)] && (rd_disc_q[$past(stg_trk_q, 2)] || !rd_mout_q[$past(stg_trk_q, 2)])));

  a_byp_mem_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_byp |=> mem_req_valid && !mem_req_write && mem_req_tag == stg_trk_q);

  // a discarded early read holds its tag until it is answered, and its
  // answer neither fills the line buffer nor counts as the tracker's read
  logic [47:0] disc_unheld;

  always_comb begin
    for (int t = 0; t < RD_N; t++) begin
      disc_unheld[t] = rd_disc_q[t] && !tag_busy[t] && !(mem_req_valid && mem_req_tag == t);
    end
  end

  a_disc_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) disc_unheld == '0);

  a_disc_no_reread :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_disc_q & (rd_mret_q | ~rd_mout_q)) == '0);

  a_disc_no_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rsp_valid && mem_rsp_ready && !mem_rsp_write && mem_rsp_tag < 6'd48 && rd_disc_q[mem_rsp_tag]
      |-> !(buf_write && buf_waddr == mem_rsp_tag) ##1 !rd_mret_q[$past(mem_rsp_tag)]);

  a_byp_staged :
  assert property (@(posedge clk) disable iff (!rst_n) stg_byp |-> stg_valid_q && stg_byp_q);

  // every read taken from a queue head reaches one free tracker and one free
  // table entry through the arrival stage, none lost and none shared
  a_take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) u_arv.rd_take == |(hom_rd_ready & lnk_hom_rd_valid));

  a_take_tracker_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_arv.rd_take |-> !rd_live_now[u_arv.rd_new]);

  a_take_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_arv.rd_take |-> !blt_valid_now[u_blt.blt_new]);

  a_take_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_arv.rd_take |=> stg_valid_q && stg_trk_q == $past(u_arv.rd_new) && u_blt.new_valid_q &&
      u_blt.new_idx_q == $past(u_blt.blt_new) && u_blt.new_addr_q == $past(u_arv.rd_addr));

  a_stg_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) stg_valid_q |-> $past(u_arv.rd_take));

  a_stg_tracker_free :
  assert property (@(posedge clk) disable iff (!rst_n) stg_valid_q |-> !rd_live_q[stg_trk_q]);

  a_stg_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_blt.new_valid_q |-> !blt_valid_q[u_blt.new_idx_q]);

  a_stg_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_valid_q |=> rd_live_q[$past(stg_trk_q)] && rd_wait_q[$past(stg_trk_q)] &&
      trk_addr_q[$past(stg_trk_q)] == $past(u_ser.stg_addr_q));

  a_stg_entry_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_blt.new_valid_q |=> blt_valid_q[$past(u_blt.new_idx_q)] && rd_blt_q[$past(stg_trk_q)] == $past(u_blt.new_idx_q));

  a_res_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ser.res_valid_q |-> rd_live_q[u_ser.res_trk_q] && rd_wait_q[u_ser.res_trk_q]);


  // writeback arrival stage
  a_wb_stg_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_wbt.stg_valid_q |-> !wb_live_q[u_wbt.stg_wb_q]);

  a_wb_stg_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wbt.stg_valid_q |=> wb_live_q[$past(u_wbt.stg_wb_q)] &&
      trk_addr_q[RD_N+$past(u_wbt.stg_wb_q)] == $past(u_blt.wb_new_addr_q));

  a_wb_stg_one_pred :
  assert property (@(posedge clk) disable iff (!rst_n) u_wbt.stg_valid_q |-> $onehot0(
      u_wbt.stg_hit
  ));

  a_wb_take_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_arv.wb_take |=> u_wbt.stg_valid_q && u_wbt.stg_wb_q == $past(u_arv.wb_new) && u_blt.wb_new_valid_q &&
      u_blt.wb_new_idx_q == $past(u_arv.wb_new) && u_blt.wb_new_addr_q == $past(u_arv.wb_addr));

  a_wb_take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) u_arv.wb_take == |(hom_wb_ready & lnk_hom_wb_valid));

  a_wb_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_arv.wb_take |-> !wb_live_now[u_arv.wb_new]);

  a_wb_stg_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) u_wbt.stg_valid_q |-> $past(u_arv.wb_take));

  // completion register
  a_comp_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_done_q |-> blt_valid_q[comp_blt_q] && !blt_ack_q[comp_blt_q]);

  a_comp_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) comp_done_q |-> !blt_done_q[comp_blt_q]);


  // a read tracker is freed only when no snoop response and no memory read
  // can still arrive for it, so its id is not reused under a message
  generate
    for (genvar t = 0; t < RD_N; t++) begin : g_rd_quiet
      a_rd_free_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
          !aeg_hom.rd_done[t] || (rd_pend_q[t] == '0 && !rd_mout_q[t]));
    end
  endgenerate

endmodule

bind aeg_hom aeg_hom_sva u_sva (.*);
