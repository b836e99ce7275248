module aeg_biv (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // slots and sweeps do not depend on the socket number
    input wire [1:0] socket_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire rfa_init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // the filter applies the way mask that each sweep op sampled at P0
    input wire [7:0] cfg_way_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // sweeps
    input wire cfg_swp_way_start,
    input wire cfg_swp_depart_start,
    input wire [1:0] cfg_swp_depart_socket,
    input wire cfg_swp_flush_start,
    output wire biv_swp_busy,
    output wire [10:0] biv_swp_progress,
    output wire biv_swp_valid,
    input wire rfa_swp_ready,
    output wire [66:0] biv_swp_op,

    // p2 slot search
    input wire rfa_qry_valid_p2,
    /* verilator lint_off UNUSEDSIGNAL */
    // slots match whole regions
    input wire [41:0] rfa_qry_addr_p2,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire biv_slot_hit_p2,
    output wire [1:0] biv_slot_idx_p2,
    output wire [63:0] biv_slot_pres_p2,
    output wire [3:0] biv_free_mask,
    output wire biv_slot_freed,

    // filter results
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    /* verilator lint_off UNUSEDSIGNAL */
    // line index for evictions and bank and set for sweeps
    input wire [41:0] rfa_res_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire rfa_res_slot_hit,
    input wire [1:0] rfa_res_slot,
    input wire rfa_res_vic_valid,
    input wire [1:0] rfa_res_vic_slot,
    input wire [35:0] rfa_res_vic_region,
    input wire [63:0] rfa_res_vic_pres,
    input wire rfa_res_swp_pinned,

    // writeback tracker reservation
    output wire biv_rsv_valid,
    input wire rqt_rsv_ready,
    output wire [41:0] biv_rsv_addr,
    input wire [6:0] rqt_rsv_id,
    output wire biv_fin_valid,
    output wire [6:0] biv_fin_id,
    output wire biv_fin_dirty,
    output wire [511:0] biv_fin_data,

    // back-invalidations through the snoop responder
    output wire biv_binv_valid,
    input wire snp_binv_ready,
    output wire [41:0] biv_binv_addr,
    output wire [8:0] biv_binv_tag,
    input wire snp_biv_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 8 only tells the snoop responder where to route the answer
    input wire [8:0] snp_biv_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] snp_biv_state,
    input wire [511:0] snp_biv_data
);

  // shared definitions, each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_LINE_W = AEG_BIV_W + AEG_LIDX_W;
  localparam SLOT_LINES = AEG_BIV_N * AEG_LINES;

  // slots
  reg [AEG_BIV_N-1:0] slot_valid_q;
  reg [AEG_REGION_W-1:0] slot_region_q[0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] slot_pres_q[0:AEG_BIV_N-1];

  // per line: picked for reservation, reserved, backinv sent
  reg [AEG_LINES-1:0] slot_pick_q[0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] slot_rsvd_q[0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] slot_sent_q[0:AEG_BIV_N-1];
  reg [AEG_RQT_W-1:0] line_rsv_id_q[0:SLOT_LINES-1];

  reg freed_q;

  // lowest set bit, from the shared one-hot functions
  localparam N = AEG_LINES;
  localparam ID_W = AEG_LIDX_W;

  `include "aeg_onehot.vh"

  // index of the lowest set bit, halves merged level by level so that the
  // index does not wait for the one-hot of the lowest bit
  function [AEG_LIDX_W-1:0] lowest_index;
    input [AEG_LINES-1:0] vec;
    integer level;
    integer k;
    reg [AEG_LINES-1:0] found;
    reg [AEG_LINES*AEG_LIDX_W-1:0] index;
    reg [AEG_LIDX_W-1:0] step;
    begin
      found = vec;
      index = {AEG_LINES * AEG_LIDX_W{1'b0}};
      for (level = 0; level < AEG_LIDX_W; level = level + 1) begin
        step = {AEG_LIDX_W{1'b0}};
        step[level] = 1'b1;
        for (k = 0; k < (AEG_LINES >> (level + 1)); k = k + 1) begin
          index[k*AEG_LIDX_W+:AEG_LIDX_W] = found[2*k] ? index[2*k*AEG_LIDX_W+:AEG_LIDX_W] :
              (index[(2*k+1)*AEG_LIDX_W+:AEG_LIDX_W] | step);
          found[k] = found[2*k] | found[2*k+1];
        end
      end
      lowest_index = index[AEG_LIDX_W-1:0];
    end
  endfunction

  // reservation pick, round robin over slots, lowest line first. every slot
  // finds its own lowest line, and the slot choice only selects among them.
  reg [AEG_BIV_N-1:0] rsv_cand;
  reg [AEG_LINES-1:0] rsv_cand_oh[0:AEG_BIV_N-1];
  reg [AEG_LIDX_W-1:0] rsv_cand_line[0:AEG_BIV_N-1];
  reg [AEG_BIV_N-1:0] binv_cand;
  reg [AEG_LINES-1:0] binv_cand_oh[0:AEG_BIV_N-1];
  reg [AEG_LIDX_W-1:0] binv_cand_line[0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] rsv_open;
  always @(*) begin : b_cand
    integer s;
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      rsv_open = slot_pres_q[s] & ~slot_pick_q[s];
      rsv_cand[s] = slot_valid_q[s] & (|rsv_open);
      rsv_cand_oh[s] = lowest(rsv_open);
      rsv_cand_line[s] = lowest_index(rsv_open);
      binv_cand[s] = slot_valid_q[s] & (|slot_rsvd_q[s]);
      binv_cand_oh[s] = lowest(slot_rsvd_q[s]);
      binv_cand_line[s] = lowest_index(slot_rsvd_q[s]);
    end
  end

  // the grant of each slot comes straight from the one-hot pick, so no slot
  // number is decoded again on the way back into the slot maps
  reg rsv_valid_q;
  reg binv_valid_q;
  wire rsv_open_stage = ~rsv_valid_q | rqt_rsv_ready;
  wire binv_open_stage = ~binv_valid_q | snp_binv_ready;
  wire rsv_any;
  wire binv_any;
  wire [AEG_BIV_W-1:0] rsv_pick_slot;
  wire [AEG_BIV_W-1:0] binv_pick_slot;
  wire [AEG_BIV_N-1:0] rsv_pick_oh;
  wire [AEG_BIV_N-1:0] binv_pick_oh;

  aeg_rr_pick #(
      .N(AEG_BIV_N),
      .W(AEG_BIV_W)
  ) u_rsv_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsv_cand),
      .advance(rsv_open_stage),
      .any(rsv_any),
      .idx(rsv_pick_slot),
      .onehot(rsv_pick_oh)
  );

  aeg_rr_pick #(
      .N(AEG_BIV_N),
      .W(AEG_BIV_W)
  ) u_binv_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(binv_cand),
      .advance(binv_open_stage),
      .any(binv_any),
      .idx(binv_pick_slot),
      .onehot(binv_pick_oh)
  );

  wire [AEG_BIV_N-1:0] rsv_grant = rsv_open_stage ? rsv_pick_oh : {AEG_BIV_N{1'b0}};
  wire [AEG_BIV_N-1:0] binv_grant = binv_open_stage ? binv_pick_oh : {AEG_BIV_N{1'b0}};

  // the line and region are selected by the one-hot pick, not its index
  reg [AEG_LIDX_W-1:0] rsv_pick_line;
  reg [AEG_LIDX_W-1:0] binv_pick_line;
  reg [AEG_REGION_W-1:0] rsv_pick_region;
  reg [AEG_REGION_W-1:0] binv_pick_region;

  always @(*) begin : b_pick_select
    integer s;
    rsv_pick_line = {AEG_LIDX_W{1'b0}};
    binv_pick_line = {AEG_LIDX_W{1'b0}};
    rsv_pick_region = {AEG_REGION_W{1'b0}};
    binv_pick_region = {AEG_REGION_W{1'b0}};
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      rsv_pick_line = rsv_pick_line | (rsv_cand_line[s] & {AEG_LIDX_W{rsv_pick_oh[s]}});
      binv_pick_line = binv_pick_line | (binv_cand_line[s] & {AEG_LIDX_W{binv_pick_oh[s]}});
      rsv_pick_region = rsv_pick_region | (slot_region_q[s] & {AEG_REGION_W{rsv_pick_oh[s]}});
      binv_pick_region = binv_pick_region | (slot_region_q[s] & {AEG_REGION_W{binv_pick_oh[s]}});
    end
  end

  // reservation stage
  reg [AEG_BIV_W-1:0] rsv_slot_q;
  reg [AEG_LIDX_W-1:0] rsv_line_q;
  reg [AEG_LINE_W-1:0] rsv_addr_q;
  wire rsv_fire = rsv_valid_q & rqt_rsv_ready;
  wire rsv_load = rsv_any & rsv_open_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= 1'b0;
    end else if (rsv_load) begin
      rsv_valid_q <= 1'b1;
    end else if (rqt_rsv_ready) begin
      rsv_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsv_load) begin
      rsv_slot_q <= rsv_pick_slot;
      rsv_line_q <= rsv_pick_line;
      rsv_addr_q <= {rsv_pick_region, rsv_pick_line};
    end
    if (rsv_fire) begin
      line_rsv_id_q[{rsv_slot_q, rsv_line_q}] <= rqt_rsv_id;
    end
  end

  assign biv_rsv_valid = rsv_valid_q;
  assign biv_rsv_addr  = rsv_addr_q;

  // back-invalidation stage
  reg [AEG_LINE_W-1:0] binv_addr_q;
  reg [AEG_LLC_TAG_W-1:0] binv_tag_q;
  wire binv_load = binv_any & binv_open_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_valid_q <= 1'b0;
    end else if (binv_load) begin
      binv_valid_q <= 1'b1;
    end else if (snp_binv_ready) begin
      binv_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (binv_load) begin
      binv_addr_q <= {binv_pick_region, binv_pick_line};
      binv_tag_q  <= {1'b1, binv_pick_slot, binv_pick_line};
    end
  end

  assign biv_binv_valid = binv_valid_q;
  assign biv_binv_addr  = binv_addr_q;
  assign biv_binv_tag   = binv_tag_q;

  // llc answers
  wire [ AEG_BIV_W-1:0] fin_slot = snp_biv_tag[AEG_LIDX_W+:AEG_BIV_W];
  wire [AEG_LIDX_W-1:0] fin_line = snp_biv_tag[AEG_LIDX_W-1:0];

  assign biv_fin_valid = snp_biv_valid;
  assign biv_fin_id = line_rsv_id_q[snp_biv_tag[SLOT_LINE_W-1:0]];
  assign biv_fin_dirty = (snp_biv_state == AEG_ST_M);
  assign biv_fin_data = snp_biv_data;

  // evictions of a line held by a slot
  wire res_evict = rfa_res_valid & rfa_res_slot_hit &
      ((rfa_res_type == AEG_OP_EVICT_CLEAN) | (rfa_res_type == AEG_OP_WB_DIRTY));
  wire [AEG_LIDX_W-1:0] res_line = rfa_res_addr[AEG_LIDX_W-1:0];

  // slot release once every line is answered
  reg [AEG_BIV_N-1:0] slot_empty;
  always @(*) begin : b_empty
    integer s;
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      slot_empty[s] = slot_valid_q[s] & ~(|slot_pres_q[s]) & ~(|slot_pick_q[s]);
    end
  end

  // slot line map updates
  reg [AEG_LINES-1:0] pres_clr  [0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] pick_set  [0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] pick_clr  [0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] rsvd_set  [0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] rsvd_clr  [0:AEG_BIV_N-1];
  reg [AEG_LINES-1:0] sent_set  [0:AEG_BIV_N-1];
  reg [AEG_BIV_N-1:0] slot_fill;
  always @(*) begin : b_map_updates
    integer s;
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      pres_clr[s]  = {AEG_LINES{1'b0}};
      pick_set[s]  = {AEG_LINES{1'b0}};
      pick_clr[s]  = {AEG_LINES{1'b0}};
      rsvd_set[s]  = {AEG_LINES{1'b0}};
      rsvd_clr[s]  = {AEG_LINES{1'b0}};
      sent_set[s]  = {AEG_LINES{1'b0}};
      slot_fill[s] = rfa_res_vic_valid & (rfa_res_vic_slot == s[AEG_BIV_W-1:0]);
      if (res_evict && rfa_res_slot == s[AEG_BIV_W-1:0]) begin
        pres_clr[s][res_line] = 1'b1;
      end
      if (snp_biv_valid && fin_slot == s[AEG_BIV_W-1:0]) begin
        pres_clr[s][fin_line] = 1'b1;
        pick_clr[s][fin_line] = 1'b1;
      end
      if (rsv_grant[s]) begin
        pick_set[s] = rsv_cand_oh[s];
      end
      if (rsv_fire && rsv_slot_q == s[AEG_BIV_W-1:0]) begin
        rsvd_set[s][rsv_line_q] = 1'b1;
      end
      if (binv_grant[s]) begin
        rsvd_clr[s] = binv_cand_oh[s];
        sent_set[s] = binv_cand_oh[s];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_slot_maps
    integer s;
    if (!rst_n) begin
      slot_valid_q <= {AEG_BIV_N{1'b0}};
      freed_q <= 1'b0;
      for (s = 0; s < AEG_BIV_N; s = s + 1) begin
        slot_pres_q[s] <= {AEG_LINES{1'b0}};
        slot_pick_q[s] <= {AEG_LINES{1'b0}};
        slot_rsvd_q[s] <= {AEG_LINES{1'b0}};
        slot_sent_q[s] <= {AEG_LINES{1'b0}};
      end
    end else begin
      freed_q <= |slot_empty;
      for (s = 0; s < AEG_BIV_N; s = s + 1) begin
        if (slot_fill[s]) begin
          slot_valid_q[s] <= 1'b1;
          slot_pres_q[s]  <= rfa_res_vic_pres;
          slot_pick_q[s]  <= {AEG_LINES{1'b0}};
          slot_rsvd_q[s]  <= {AEG_LINES{1'b0}};
          slot_sent_q[s]  <= {AEG_LINES{1'b0}};
        end else begin
          if (slot_empty[s]) begin
            slot_valid_q[s] <= 1'b0;
          end
          slot_pres_q[s] <= slot_pres_q[s] & ~pres_clr[s];
          slot_pick_q[s] <= (slot_pick_q[s] | pick_set[s]) & ~pick_clr[s];
          slot_rsvd_q[s] <= (slot_rsvd_q[s] | rsvd_set[s]) & ~rsvd_clr[s];
          slot_sent_q[s] <= (slot_sent_q[s] | sent_set[s]) & ~pick_clr[s];
        end
      end
    end
  end

  always @(posedge clk) begin : b_slot_region
    integer s;
    for (s = 0; s < AEG_BIV_N; s = s + 1) begin
      if (slot_fill[s]) begin
        slot_region_q[s] <= rfa_res_vic_region;
      end
    end
  end

  assign biv_free_mask  = ~slot_valid_q;
  assign biv_slot_freed = freed_q;

  // p2 search, with the result register forwarded: a victim moved into a
  // slot by the op ahead is only on the result bus when this op is in P2
  wire [AEG_REGION_W-1:0] qry_region = rfa_qry_addr_p2[AEG_LINE_W-1:AEG_LIDX_W];
  wire vic_match = rfa_res_vic_valid & (rfa_res_vic_region == qry_region);
  reg [AEG_BIV_N-1:0] slot_match;
  reg [AEG_BIV_W-1:0] match_idx;
  always @(*) begin : b_match
    integer s;
    match_idx = {AEG_BIV_W{1'b0}};
    for (s = AEG_BIV_N - 1; s >= 0; s = s - 1) begin
      slot_match[s] = slot_valid_q[s] & (slot_region_q[s] == qry_region);
      if (slot_match[s]) begin
        match_idx = s[AEG_BIV_W-1:0];
      end
    end
  end

  reg [AEG_LINES-1:0] evict_mask;
  always @(*) begin
    evict_mask = {AEG_LINES{1'b0}};
    if (res_evict && rfa_res_slot == match_idx) begin
      evict_mask[res_line] = 1'b1;
    end
  end

  wire slot_hit = rfa_qry_valid_p2 & (vic_match | (|slot_match));
  assign biv_slot_hit_p2 = slot_hit;
  assign biv_slot_idx_p2 = vic_match ? rfa_res_vic_slot : match_idx;
  assign biv_slot_pres_p2 = ~slot_hit ? {AEG_LINES{1'b0}} :
      vic_match ? rfa_res_vic_pres : (slot_pres_q[match_idx] & ~evict_mask);

  aeg_biv_swp u_swp (
      .clk(clk),
      .rst_n(rst_n),
      .rfa_init_done(rfa_init_done),
      .cfg_swp_way_start(cfg_swp_way_start),
      .cfg_swp_depart_start(cfg_swp_depart_start),
      .cfg_swp_depart_socket(cfg_swp_depart_socket),
      .cfg_swp_flush_start(cfg_swp_flush_start),
      .biv_swp_busy(biv_swp_busy),
      .biv_swp_progress(biv_swp_progress),
      .biv_swp_valid(biv_swp_valid),
      .rfa_swp_ready(rfa_swp_ready),
      .biv_swp_op(biv_swp_op),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_set(rfa_res_addr[AEG_LA_BANK_LSB+:AEG_SET_W+AEG_BANK_W]),
      .rfa_res_swp_pinned(rfa_res_swp_pinned)
  );

endmodule
