module aeg_biv_sva (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // the design's asynchronous reset also disables the assertions
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [ 3:0] slot_valid_q,
    input logic [35:0] slot_region_q[0:3],
    input logic [63:0] slot_pres_q  [0:3],
    input logic [63:0] slot_pick_q  [0:3],
    input logic [63:0] slot_rsvd_q  [0:3],
    input logic [63:0] slot_sent_q  [0:3],

    input logic rfa_res_vic_valid,
    input logic [1:0] rfa_res_vic_slot,
    input logic [35:0] rfa_res_vic_region,

    input logic biv_rsv_valid,
    input logic rqt_rsv_ready,
    input logic [41:0] biv_rsv_addr,
    input logic rsv_fire,
    input logic [1:0] rsv_slot_q,

    input logic biv_binv_valid,
    input logic snp_binv_ready,
    input logic [41:0] biv_binv_addr,
    input logic [8:0] biv_binv_tag,
    input logic binv_load,
    input logic [1:0] binv_pick_slot,
    input logic [5:0] binv_pick_line,

    input logic snp_biv_valid,
    input logic [8:0] snp_biv_tag,

    input logic biv_swp_valid,
    input logic rfa_swp_ready,
    input logic [66:0] biv_swp_op,

    input logic rfa_res_valid,
    input logic [3:0] rfa_res_type,
    input logic [41:0] rfa_res_addr,
    input logic rfa_res_swp_pinned,
    input logic swp_start,
    input logic swp_active
);

  // shared definitions, each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [1:0] binv_slot = biv_binv_tag[7:6];
  wire [5:0] binv_line = biv_binv_tag[5:0];
  wire [1:0] fin_slot = snp_biv_tag[7:6];
  wire [5:0] fin_line = snp_biv_tag[5:0];
  wire [3:0] swp_type = biv_swp_op[AEG_OP_TYPE_LSB+:AEG_OPT_W];

  genvar s;
  genvar t;
  generate
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin : g_slot
      wire [63:0] pres = slot_pres_q[s];
      wire [63:0] pick = slot_pick_q[s];
      wire [63:0] rsvd = slot_rsvd_q[s];
      wire [63:0] sent = slot_sent_q[s];

      // previous cycle, kept by hand because $past of a per-slot vector
      // inside a generate loop samples the wrong value in Verilator
      logic [63:0] pres_last;
      logic [63:0] pick_last;
      logic [63:0] rsvd_last;
      logic fire_here_last;
      always_ff @(posedge clk) begin
        pres_last <= pres;
        pick_last <= pick;
        rsvd_last <= rsvd;
        fire_here_last <= rsv_fire && (rsv_slot_q == s);
      end

      for (t = s + 1; t < AEG_BIV_N; t = t + 1) begin : g_pair
        // one slot per region
        a_region_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_valid_q[s] && slot_valid_q[t] |-> slot_region_q[s] != slot_region_q[t]);
      end

      // a slot frees only when empty
      a_free_empty :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          slot_valid_q[s]
      ) |-> (pres_last == 64'b0) && (pick_last == 64'b0));

      // a reservation starts every line's backinv
      a_rsvd_from_fire :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rsvd & ~rsvd_last) != 64'b0 |-> fire_here_last);

      a_maps_picked :
      assert property (@(posedge clk) disable iff (!rst_n) ((rsvd | sent) & ~pick) == 64'b0);

      a_maps_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !slot_valid_q[s] |-> (pres | pick) == 64'b0);
    end
  endgenerate

  // victims only into a free slot, never for a region already held
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfa_res_vic_valid |-> !slot_valid_q[rfa_res_vic_slot]);

  a_fill_new_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfa_res_vic_valid |->
      !(slot_valid_q[0] && slot_region_q[0] == rfa_res_vic_region) &&
      !(slot_valid_q[1] && slot_region_q[1] == rfa_res_vic_region) &&
      !(slot_valid_q[2] && slot_region_q[2] == rfa_res_vic_region) &&
      !(slot_valid_q[3] && slot_region_q[3] == rfa_res_vic_region));

  // no backinv without a reservation
  a_binv_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      binv_load |-> slot_rsvd_q[binv_pick_slot][binv_pick_line]);

  a_binv_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      biv_binv_valid |-> biv_binv_tag[8] && slot_valid_q[binv_slot] &&
      slot_sent_q[binv_slot][binv_line] &&
      (biv_binv_addr == {slot_region_q[binv_slot], binv_line}));

  // answers only for lines outstanding
  a_fin_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_biv_valid |-> snp_biv_tag[8] && slot_valid_q[fin_slot] &&
      slot_sent_q[fin_slot][fin_line]);

  // handshakes hold until taken
  a_rsv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      biv_rsv_valid && !rqt_rsv_ready |=> biv_rsv_valid && $stable(
      biv_rsv_addr
  ));

  a_binv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      biv_binv_valid && !snp_binv_ready |=> biv_binv_valid && $stable(
      biv_binv_addr
  ) && $stable(
      biv_binv_tag
  ));

  a_swp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      biv_swp_valid && !rfa_swp_ready |=> biv_swp_valid && $stable(
      biv_swp_op
  ));

  a_swp_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      biv_swp_valid |-> (swp_type == AEG_OP_SWP_WAY) || (swp_type == AEG_OP_SWP_DEPART) ||
      (swp_type == AEG_OP_SWP_FLUSH));

  // sweep walk: in one pass every bank and set is offered once in walk order,
  // apart from revisits of sets reported pinned, and finished exactly once
  localparam WALK_W = AEG_BANK_W + AEG_SET_W;
  localparam WALK_SETS = AEG_BANKS * AEG_SETS;

  wire [WALK_W-1:0] swp_set = biv_swp_op[AEG_OP_ADDR_LSB+AEG_LA_BANK_LSB+:WALK_W];
  wire [WALK_W-1:0] res_set = rfa_res_addr[AEG_LA_BANK_LSB+:WALK_W];
  wire swp_fire = biv_swp_valid && rfa_swp_ready;
  wire res_swp = rfa_res_valid && ((rfa_res_type == AEG_OP_SWP_WAY) ||
      (rfa_res_type == AEG_OP_SWP_DEPART) || (rfa_res_type == AEG_OP_SWP_FLUSH));

  logic [WALK_SETS-1:0] walk_revisit;
  logic [WALK_SETS-1:0] walk_done;
  logic [WALK_W:0] walk_next;
  logic [WALK_W:0] walk_done_count;
  wire walk_is_revisit = walk_revisit[swp_set];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_revisit <= '0;
      walk_done <= '0;
      walk_next <= '0;
      walk_done_count <= '0;
    end else if (swp_start) begin
      walk_revisit <= '0;
      walk_done <= '0;
      walk_next <= '0;
      walk_done_count <= '0;
    end else begin
      if (swp_fire && !walk_is_revisit) begin
        walk_next <= walk_next + 1'b1;
      end
      if (res_swp && rfa_res_swp_pinned) begin
        walk_revisit[res_set] <= 1'b1;
      end
      if (res_swp && !rfa_res_swp_pinned) begin
        walk_revisit[res_set] <= 1'b0;
        walk_done[res_set] <= 1'b1;
        walk_done_count <= walk_done_count + 1'b1;
      end
    end
  end

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swp_fire && !walk_is_revisit) |-> (walk_next < WALK_SETS) && (swp_set == walk_next[WALK_W-1:0]));

  a_walk_active :
  assert property (@(posedge clk) disable iff (!rst_n) swp_fire |-> swp_active);

  a_walk_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_swp && !rfa_res_swp_pinned) |-> !walk_done[res_set]);

  a_walk_pinned_revisited :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_swp && rfa_res_swp_pinned) |-> !walk_done[res_set]);

  // a pass ends once every set is done, and only then
  a_walk_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(swp_active) |-> ($past(walk_done_count) == WALK_SETS) && ($past(walk_next) == WALK_SETS));

  a_walk_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swp_active && !swp_start && (walk_done_count == WALK_SETS)) |=> !swp_active);

endmodule

bind aeg_biv aeg_biv_sva u_sva (
    .*,
    .swp_start(u_swp.start),
    .swp_active(u_swp.active_q)
);
