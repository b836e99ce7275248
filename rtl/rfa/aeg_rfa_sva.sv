module aeg_rfa_sva (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [1:0] socket_id,
    input logic rfa_init_done,
    input logic [4:0] src_valid,
    input logic [4:0] src_ready,
    input logic rsv_hold,
    input logic valid_p0,
    input logic [1:0] bank_p0,
    input logic [7:0] set_p0,
    input logic valid_p1,
    input logic [1:0] bank_p1,
    input logic [7:0] set_p1,
    input logic valid_p2,
    input logic [7:0] hit_merged_p2,
    input logic valid_p3,
    input logic [1:0] bank_p3,
    input logic [7:0] hit_p3,
    input logic valid_p4,
    input logic push_p4,
    input logic [1:0] bank_p4,
    input logic [767:0] row_p4,
    input logic [55:0] count_p4,
    input logic [15:0] bank_load_flat,
    input logic [11:0] bank_count_flat,
    input logic [3:0] bank_push_held,
    input logic vic_valid_p3,
    input logic [1:0] vic_slot_p3,
    input logic [3:0] free_slots_p3,
    input logic [3:0] biv_free_mask,
    input logic [767:0] rse_row,
    input logic rse_row_write,
    input logic rse_changed,
    input logic [3:0] rse_sset,
    input logic rfa_res_valid,
    input logic block_p3,
    input logic retry_p3,
    input logic [7:0] alloc_p3,
    input logic [7:0] rfa_p3_hit,
    input logic [3:0] rsv_valid_q,
    input logic [9:0] rsv_key_q[0:3],
    input logic [3:0] rsv_pend_q,
    input logic [111:0] rsv_queue_valid,
    input logic [1119:0] rsv_queue_key,
    input logic [111:0] rsv_queue_rem,
    input logic rsv_ins_q,
    input logic [9:0] rsv_ins_key_q,
    input logic rsv_take,
    input logic learn_wait_p3,
    input logic rsv_wake_valid_q,
    input logic [9:0] rsv_wake_bankset_q
);

  `include "aeg_defs.vh"

  localparam SRC_N = 5;
  localparam SRC_SWP = 4;
  localparam SWEEP_LIMIT = 24;

  // init gates every op and result
  a_res_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rfa_res_valid |-> rfa_init_done);

  a_op_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p0 |-> rfa_init_done);

  // same-set spacing
  a_set_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_p0 && valid_p1) |-> !((bank_p0 == bank_p1) && (set_p0 == set_p1)));

  // one grant per cycle
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (src_ready & (src_ready - 5'd1)) == 5'd0);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (src_ready & ~src_valid) == 5'd0);

  // starvation guard for every source but the first, the sweep has a longer
  // bound. cycles held for a reservation resolution are not counted.
  logic [4:0] starve_q[SRC_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SRC_N; i++) begin
        starve_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SRC_N; i++) begin
        if (!rfa_init_done || !src_valid[i] || src_ready[i]) begin
          starve_q[i] <= '0;
        end else if (!rsv_hold && starve_q[i] != '1) begin
          starve_q[i] <= starve_q[i] + 5'd1;
        end
      end
    end
  end

  genvar s;
  generate
    for (s = 1; s < SRC_SWP; s = s + 1) begin : g_starve
      a_starve :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rfa_init_done && src_valid[s] && !src_ready[s] && !rsv_hold) |->
          starve_q[s] < AEG_STARVE_LIMIT - 1);
    end
  endgenerate

  a_starve_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rfa_init_done && src_valid[SRC_SWP] && !src_ready[SRC_SWP] && !rsv_hold) |->
      starve_q[SRC_SWP] < SWEEP_LIMIT - 1);

  // a resolution hold lasts at most 15 cycles, six for the first resolution
  // and three for each of up to three more
  localparam HOLD_LIMIT = 15;
  logic [4:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (!rsv_hold) begin
      hold_q <= '0;
    end else if (hold_q != '1) begin
      hold_q <= hold_q + 5'd1;
    end
  end

  a_rsv_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_hold |-> hold_q < HOLD_LIMIT);

  // write buffers
  genvar b;
  generate
    for (b = 0; b < AEG_BANKS; b = b + 1) begin : g_wbuf
      a_load :
      assert property (@(posedge clk) disable iff (!rst_n) bank_load_flat[4*b+:4] <= 4'd4);

      a_push_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          (push_p4 && (bank_p4 == b) && !bank_push_held[b]) |-> (bank_count_flat[3*b+:3] < 3'd4));
    end
  endgenerate

  // presence counts kept beside the p4 row
  generate
    for (b = 0; b < AEG_WAYS; b = b + 1) begin : g_count
      a_count_p4 :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_p4 |-> (count_p4[7*b+:7] == $countones(
          row_p4[b*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES]
      )));
    end
  endgenerate

  // hits
  a_hit_onehot_p2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p2 |-> ((hit_merged_p2 & (hit_merged_p2 - 8'd1)) == 8'd0));

  a_hit_onehot_p3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |-> ((hit_p3 & (hit_p3 - 8'd1)) == 8'd0));

  // victims with presence need a free slot
  a_victim_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_p3 && vic_valid_p3) |-> (free_slots_p3[vic_slot_p3] && biv_free_mask[vic_slot_p3]));

  // next state
  a_rse_write :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_p3 && rse_changed) |-> rse_row_write);

  // a written row never holds one region twice
  function automatic logic row_unique(input logic [767:0] row);
    row_unique = 1'b1;
    for (int i = 0; i < AEG_WAYS; i++) begin
      for (int k = i + 1; k < AEG_WAYS; k++) begin
        if ((row[i*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV) &&
            (row[k*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV) &&
            (row[i*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W] ==
             row[k*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W])) begin
          row_unique = 1'b0;
        end
      end
    end
  endfunction

  a_row_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_p3 && rse_row_write && rse_changed) |-> row_unique(
      rse_row
  ));

  // a refused read gets Retry and changes nothing
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_p3 && block_p3) |-> (retry_p3 && (alloc_p3 == 8'd0) && (rfa_p3_hit == 8'd0)));

  // at most one reservation per set
  genvar r;
  genvar q;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_rsv
      for (q = r + 1; q < 4; q = q + 1) begin : g_pair
        a_rsv_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            (rsv_valid_q[r] && rsv_valid_q[q]) |-> (rsv_key_q[r] != rsv_key_q[q]));
      end
    end
  endgenerate

  // a read waiting for the learning lookup gets Retry and changes nothing
  a_learn_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_p3 && learn_wait_p3) |-> (retry_p3 && (alloc_p3 == 8'd0) && (rfa_p3_hit == 8'd0)));

  // every release wakes its set, which keeps its entry until a resolution
  function automatic logic rsv_has(input logic [3:0] valid, input logic [9:0] key[0:3],
                                   input logic [9:0] bankset);
    rsv_has = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (valid[i] && (key[i] == bankset)) begin
        rsv_has = 1'b1;
      end
    end
  endfunction

  a_rsv_wake_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_wake_valid_q |-> rsv_has(rsv_valid_q, rsv_key_q, rsv_wake_bankset_q));

  generate
    for (r = 0; r < 4; r = r + 1) begin : g_rsv_free
      a_rsv_free_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          $fell(rsv_valid_q[r]) |-> $past(rsv_pend_q[r]));
    end
  endgenerate

  // waiting records fill the queue from its oldest entry up
  a_rsv_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsv_queue_valid & (rsv_queue_valid + 112'd1)) == 112'd0);

  // a take never passes a record of a set without a reservation, counting the
  // insert of the cycle before and leaving out the removal decided then
  logic rsv_uncovered;

  always_comb begin
    rsv_uncovered = rsv_ins_q && !rsv_has(rsv_valid_q, rsv_key_q, rsv_ins_key_q);
    for (int i = 0; i < 112; i++) begin
      if (rsv_queue_valid[i] && !rsv_queue_rem[i] &&
          !rsv_has(rsv_valid_q, rsv_key_q, rsv_queue_key[10*i+:10])) begin
        rsv_uncovered = 1'b1;
      end
    end
  end

  a_rsv_take_first :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_take |-> !rsv_uncovered);

  a_sset_self :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p3 |-> !rse_sset[socket_id]);


  // every op sees the row left by the op of its set before it, whether that
  // row comes from a forward or from the macro. one set is tracked from one p3
  // op to the next, and another is taken once it has been idle for 64 cycles
  logic fwd_busy_q;
  logic [9:0] fwd_key_q;
  logic [767:0] fwd_row_q;
  logic [5:0] fwd_idle_q;
  wire [9:0] key_p3 = {aeg_rfa.set_p3, bank_p3};
  wire fwd_same = fwd_busy_q && valid_p3 && key_p3 == fwd_key_q;
  wire fwd_take = valid_p3 && (!fwd_busy_q || fwd_same || fwd_idle_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_busy_q <= 1'b0;
      fwd_idle_q <= '0;
    end else if (fwd_take) begin
      fwd_busy_q <= 1'b1;
      fwd_idle_q <= '0;
      fwd_key_q  <= key_p3;
      fwd_row_q  <= rse_row;
    end else if (fwd_idle_q != '1) begin
      fwd_idle_q <= fwd_idle_q + 1'b1;
    end
  end

  a_fwd_row :
  assert property (@(posedge clk) disable iff (!rst_n) !fwd_same || aeg_rfa.rfa_p3_row == fwd_row_q);

endmodule

bind aeg_rfa aeg_rfa_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .rfa_init_done(rfa_init_done),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .rsv_hold(rsv_hold),
    .valid_p0(valid_p0),
    .bank_p0(bank_p0),
    .set_p0(set_p0),
    .valid_p1(valid_p1),
    .bank_p1(bank_p1),
    .set_p1(set_p1),
    .valid_p2(valid_p2),
    .hit_merged_p2(hit_merged_p2),
    .valid_p3(valid_p3),
    .bank_p3(bank_p3),
    .hit_p3(hit_p3),
    .valid_p4(last_wr_valid_q),
    .push_p4(push_p4),
    .bank_p4(last_wr_bank_q),
    .row_p4(last_wr_row_q),
    .count_p4(last_wr_count_p4),
    .bank_load_flat({bank_load[3], bank_load[2], bank_load[1], bank_load[0]}),
    .bank_count_flat({bank_count[3], bank_count[2], bank_count[1], bank_count[0]}),
    .bank_push_held(bank_push_held),
    .vic_valid_p3(vic_valid_p3),
    .vic_slot_p3(vic_slot_p3),
    .free_slots_p3(free_slots_p3),
    .biv_free_mask(biv_free_mask),
    .rse_row(rse_row),
    .rse_row_write(rse_row_write),
    .rse_changed(rse_changed),
    .rse_sset(rse_sset),
    .rfa_res_valid(rfa_res_valid),
    .block_p3(block_p3),
    .retry_p3(retry_p3),
    .alloc_p3(alloc_p3),
    .rfa_p3_hit(rfa_p3_hit),
    .rsv_valid_q(u_rsv.rsv_valid),
    .rsv_key_q(u_rsv.rsv_key),
    .rsv_pend_q(u_rsv.rsv_pend),
    .rsv_queue_valid(u_rsv.q_valid_q),
    .rsv_queue_key(u_rsv.q_key_q),
    .rsv_queue_rem(u_rsv.rem_hit_q | u_rsv.rem_here),
    .rsv_ins_q(u_rsv.ins_q),
    .rsv_ins_key_q(u_rsv.ins_key_q),
    .rsv_take(u_rsv.take),
    .learn_wait_p3(learn_wait_p3),
    .rsv_wake_valid_q(rsv_wake_valid_q),
    .rsv_wake_bankset_q(rsv_wake_bankset_q)
);
