module aeg_rfa (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,
    output wire rfa_init_done,

    // mode
    input wire cfg_filter_en,
    input wire [7:0] cfg_way_mask,
    input wire [3:0] cfg_members,
    input wire cfg_epoch,

    // op sources
    input wire rqt_mrg_valid,
    output wire rfa_mrg_ready,
    input wire [66:0] rqt_mrg_op,
    input wire snp_op_valid,
    output wire rfa_snp_op_ready,
    input wire [66:0] snp_op,
    input wire rqt_req_op_valid,
    output wire rfa_req_op_ready,
    input wire [66:0] rqt_req_op,
    input wire rqt_rpl_valid,
    output wire rfa_rpl_ready,
    input wire [66:0] rqt_rpl_op,
    input wire biv_swp_valid,
    output wire rfa_swp_ready,
    input wire [66:0] biv_swp_op,
    input wire rqt_cancel_p1,

    // p2 searches
    output wire rfa_qry_valid_p2,
    output wire [3:0] rfa_qry_type_p2,
    output wire [41:0] rfa_qry_addr_p2,
    input wire [7:0] rqt_pin_mask_p2,
    input wire [7:0] rqt_learn_mask_p2,
    input wire rqt_line_busy_p2,
    input wire rqt_region_busy_p2,
    input wire biv_slot_hit_p2,
    input wire [1:0] biv_slot_idx_p2,
    input wire [63:0] biv_slot_pres_p2,
    input wire [3:0] biv_free_mask,

    // wake events
    input wire rqt_wake_valid,
    input wire [1:0] rqt_wake_bank,
    input wire [7:0] rqt_wake_set,
    input wire biv_slot_freed,
    output wire rfa_rsv_wake_valid,
    output wire [1:0] rfa_rsv_wake_bank,
    output wire [7:0] rfa_rsv_wake_set,
    output wire rfa_rsv_wake_rd,
    output wire [6:0] rfa_rsv_wake_id,

    // p3 next state
    output wire [66:0] rfa_p3_op,
    output wire [767:0] rfa_p3_row,
    output wire [7:0] rfa_p3_hit,
    output wire [7:0] rfa_p3_alloc,
    output wire rfa_p3_filter_en,
    output wire [3:0] rfa_p3_members,
    output wire rfa_p3_line_busy,
    output wire rfa_p3_region_busy,
    output wire rfa_p3_slot_hit,
    output wire [63:0] rfa_p3_slot_pres,
    input wire [767:0] rse_row,
    input wire rse_row_write,
    input wire [3:0] rse_sset,
    input wire rse_line_pres,
    input wire rse_region_pres,
    // the bound checker alone reads rse_changed, the write is decided in p4
    /* verilator lint_off UNUSEDSIGNAL */
    input wire rse_changed,
    /* verilator lint_on UNUSEDSIGNAL */

    // result bus
    output reg rfa_res_valid,
    output reg [3:0] rfa_res_type,
    output reg [6:0] rfa_res_id,
    output reg [41:0] rfa_res_addr,
    output reg [1:0] rfa_res_soc,
    output reg rfa_res_hit,
    output reg [2:0] rfa_res_way,
    output reg rfa_res_retry,
    output reg rfa_res_park_slot,
    output reg rfa_res_wake,
    output reg [3:0] rfa_res_sset,
    output reg [1:0] rfa_res_rstate,
    output reg [3:0] rfa_res_rshr,
    output reg rfa_res_epoch,
    output reg rfa_res_filter_en,
    output reg rfa_res_line_pres,
    output reg rfa_res_region_pres,
    output reg rfa_res_slot_hit,
    output reg [1:0] rfa_res_slot,
    output reg rfa_res_vic_valid,
    output reg [1:0] rfa_res_vic_slot,
    output reg [35:0] rfa_res_vic_region,
    output reg [63:0] rfa_res_vic_pres,
    output reg rfa_res_swp_pinned
);

  `include "aeg_defs.vh"

  localparam SRC_N = 5;
  localparam SRC_REQ = 2;
  localparam WBUF_ENTRIES = 4;
  localparam LOAD_W = 4;
  localparam CLAIM_CYCLES = 3;
  localparam SHR_PORTS = AEG_SHR_W;
  localparam CNT_W = AEG_LIDX_W + 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam SUM_W = AEG_WAYS * (AEG_LINES / 4) * 3;
  localparam DIFF_N = 16;
  localparam DIFF_W = AEG_ROW_W / DIFF_N;
  localparam [AEG_SET_W-1:0] SET_ONE = 1;
  localparam [AEG_SET_W-1:0] SET_LAST = {AEG_SET_W{1'b1}};

  // op field positions
  localparam OP_BANK_LSB = AEG_OP_ADDR_LSB + AEG_LA_BANK_LSB;
  localparam OP_SET_LSB = AEG_OP_ADDR_LSB + AEG_LA_SET_LSB;
  localparam OP_TAG_LSB = AEG_OP_ADDR_LSB + AEG_LA_TAG_LSB;
  localparam OP_REGION_LSB = AEG_OP_ADDR_LSB + AEG_LA_BANK_LSB;

  integer w;
  integer p;

  // initialization walk
  reg [AEG_SET_W-1:0] init_set_q;
  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_set_q  <= {AEG_SET_W{1'b0}};
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + SET_ONE;
      if (init_set_q == SET_LAST) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign rfa_init_done = init_done_q;
  wire init_active = !init_done_q;

  // pipeline stage state
  reg valid_p1;
  reg from_req_p1;
  reg [AEG_OP_W-1:0] op_p1;
  reg filter_en_p1;
  reg [AEG_WAYS-1:0] way_mask_p1;
  reg [AEG_SOCKS-1:0] members_p1;
  reg epoch_p1;
  reg wake_p1;

  reg valid_p2;
  reg [AEG_OP_W-1:0] op_p2;
  reg [AEG_ROW_W-1:0] row_p2;
  wire [SUM_W-1:0] sum_p1;
  reg [SUM_W-1:0] sum_p2;
  reg [AEG_WAYS-1:0] hit_p2;
  reg filter_en_p2;
  reg [AEG_WAYS-1:0] way_mask_p2;
  reg [AEG_SOCKS-1:0] members_p2;
  reg epoch_p2;
  reg wake_p2;

  reg valid_p3;
  reg [AEG_OP_W-1:0] op_p3;
  reg [AEG_ROW_W-1:0] row_p3;
  reg [AEG_WAYS*CNT_W-1:0] count_p3;
  reg [AEG_WAYS-1:0] hit_p3;
  reg [AEG_WAYS-1:0] way_valid_p3;
  reg [AEG_WAYS-1:0] way_pres_p3;
  reg [AEG_WAYS*AEG_WAYS-1:0] way_ahead_p3;
  reg [AEG_WAYS-1:0] pin_p3;
  reg [AEG_WAYS-1:0] learn_p3;
  reg [AEG_WAYS-1:0] unknown_hit_p3;
  reg line_busy_p3;
  reg region_busy_p3;
  reg slot_hit_p3;
  reg [AEG_BIV_W-1:0] slot_idx_p3;
  reg [AEG_LINES-1:0] slot_pres_p3;
  reg filter_en_p3;
  reg [AEG_WAYS-1:0] way_mask_p3;
  reg [AEG_SOCKS-1:0] members_p3;
  reg epoch_p3;
  reg wake_p3;

  // p4, the row left by the previous p3 op and its write
  reg last_wr_valid_q;
  reg last_wr_write_q;
  reg [DIFF_N-1:0] last_wr_diff_q;
  reg [AEG_BANK_W-1:0] last_wr_bank_q;
  reg [AEG_SET_W-1:0] last_wr_set_q;
  reg [AEG_ROW_W-1:0] last_wr_row_q;
  reg [AEG_WAYS*CNT_W-1:0] last_wr_base_q;
  reg [AEG_WAYS-1:0] last_wr_alloc_q;
  reg [AEG_WAYS-1:0] last_wr_up_q;
  reg [AEG_WAYS-1:0] last_wr_down_q;
  reg [AEG_WAYS*CNT_W-1:0] last_wr_count_p4;
  wire push_p4 = last_wr_write_q && (|last_wr_diff_q);

  // stage fields
  wire [AEG_BANK_W-1:0] bank_p1 = op_p1[OP_BANK_LSB+:AEG_BANK_W];
  wire [AEG_SET_W-1:0] set_p1 = op_p1[OP_SET_LSB+:AEG_SET_W];
  wire [AEG_TAG_W-1:0] tag_p1 = op_p1[OP_TAG_LSB+:AEG_TAG_W];
  wire [AEG_OPT_W-1:0] type_p2 = op_p2[AEG_OP_TYPE_LSB+:AEG_OPT_W];
  wire [AEG_LINE_W-1:0] addr_p2 = op_p2[AEG_OP_ADDR_LSB+:AEG_LINE_W];
  wire [AEG_BANK_W-1:0] bank_p2 = op_p2[OP_BANK_LSB+:AEG_BANK_W];
  wire [AEG_SET_W-1:0] set_p2 = op_p2[OP_SET_LSB+:AEG_SET_W];
  wire [AEG_TAG_W-1:0] tag_p2 = op_p2[OP_TAG_LSB+:AEG_TAG_W];
  wire [AEG_REGION_W-1:0] region_p2 = op_p2[OP_REGION_LSB+:AEG_REGION_W];
  wire [AEG_OPT_W-1:0] type_p3 = op_p3[AEG_OP_TYPE_LSB+:AEG_OPT_W];
  wire [AEG_LINE_W-1:0] addr_p3 = op_p3[AEG_OP_ADDR_LSB+:AEG_LINE_W];
  wire [AEG_BANK_W-1:0] bank_p3 = op_p3[OP_BANK_LSB+:AEG_BANK_W];
  wire [AEG_SET_W-1:0] set_p3 = op_p3[OP_SET_LSB+:AEG_SET_W];
  wire read_p3 = (type_p3 == AEG_OP_RD_SHARED) || (type_p3 == AEG_OP_RD_OWN);

  // p0 arbitration, held while an overdue reservation resolution waits
  wire rsv_hold;
  wire [SRC_N-1:0] src_valid = {
    biv_swp_valid, rqt_rpl_valid, rqt_req_op_valid, snp_op_valid, rqt_mrg_valid
  };
  wire [SRC_N*AEG_OP_W-1:0] src_op = {biv_swp_op, rqt_rpl_op, rqt_req_op, snp_op, rqt_mrg_op};
  wire [SRC_N-1:0] src_ready;
  wire valid_p0;
  wire [AEG_OP_W-1:0] op_p0;
  wire [AEG_BANKS-1:0] bank_full;

  aeg_rfa_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done_q && !rsv_hold),
      .src_valid(src_valid),
      .src_op(src_op),
      .src_ready(src_ready),
      .last_valid(valid_p1),
      .last_bank(bank_p1),
      .last_set(set_p1),
      .bank_full(bank_full),
      .grant_valid(valid_p0),
      .grant_op(op_p0)
  );

  assign rfa_mrg_ready = src_ready[0];
  assign rfa_snp_op_ready = src_ready[1];
  assign rfa_req_op_ready = src_ready[2];
  assign rfa_rpl_ready = src_ready[3];
  assign rfa_swp_ready = src_ready[4];

  wire [AEG_BANK_W-1:0] bank_p0 = op_p0[OP_BANK_LSB+:AEG_BANK_W];
  wire [AEG_SET_W-1:0] set_p0 = op_p0[OP_SET_LSB+:AEG_SET_W];

  // wake events per stage, a retirement or a reservation release
  wire rsv_wake_valid_q;
  wire [AEG_BANK_W+AEG_SET_W-1:0] rsv_wake_bankset_q;
  wire [AEG_BANK_W-1:0] rsv_wake_bank = rsv_wake_bankset_q[AEG_BANK_W-1:0];
  wire [AEG_SET_W-1:0] rsv_wake_set = rsv_wake_bankset_q[AEG_BANK_W+:AEG_SET_W];

  wire wake_set_p0 = (rqt_wake_valid && (rqt_wake_bank == bank_p0) && (rqt_wake_set == set_p0)) ||
      (rsv_wake_valid_q && (rsv_wake_bank == bank_p0) && (rsv_wake_set == set_p0));
  wire wake_set_p1 = (rqt_wake_valid && (rqt_wake_bank == bank_p1) && (rqt_wake_set == set_p1)) ||
      (rsv_wake_valid_q && (rsv_wake_bank == bank_p1) && (rsv_wake_set == set_p1));
  wire wake_set_p2 = (rqt_wake_valid && (rqt_wake_bank == bank_p2) && (rqt_wake_set == set_p2)) ||
      (rsv_wake_valid_q && (rsv_wake_bank == bank_p2) && (rsv_wake_set == set_p2));
  wire wake_set_p3 = (rqt_wake_valid && (rqt_wake_bank == bank_p3) && (rqt_wake_set == set_p3)) ||
      (rsv_wake_valid_q && (rsv_wake_bank == bank_p3) && (rsv_wake_set == set_p3));

  assign rfa_rsv_wake_valid = rsv_wake_valid_q;
  assign rfa_rsv_wake_bank  = rsv_wake_bank;
  assign rfa_rsv_wake_set   = rsv_wake_set;

  // banks, write buffers and forwarding
  wire [AEG_ROW_W-1:0] bank_rdata[0:AEG_BANKS-1];
  wire [AEG_ROW_W-1:0] bank_fwd_row[0:AEG_BANKS-1];
  wire [AEG_BANKS-1:0] bank_fwd_hit;
  wire [AEG_BANKS-1:0] bank_stay_p1;
  wire [AEG_BANKS-1:0] bank_stay_p2;
  wire [AEG_BANKS-1:0] bank_stay_p3;
  wire [AEG_BANKS-1:0] bank_leave_p1;
  wire [AEG_BANKS-1:0] bank_leave_p2;
  wire [AEG_BANKS-1:0] bank_leave_p3;
  wire [AEG_BANKS-1:0] bank_drain;
  // the bound checker alone reads bank_push_held
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AEG_BANKS-1:0] bank_push_held;
  /* verilator lint_on UNUSEDSIGNAL */
  reg same_p2_p4_q;
  wire [2:0] bank_count[0:AEG_BANKS-1];
  wire [LOAD_W-1:0] bank_load[0:AEG_BANKS-1];

  genvar b;
  generate
    for (b = 0; b < AEG_BANKS; b = b + 1) begin : g_bank
      localparam [AEG_BANK_W-1:0] BANK = b;

      wire ram_enable;
      wire ram_write;
      wire [AEG_SET_W-1:0] ram_addr;
      wire [AEG_ROW_W-1:0] ram_wdata;

      aeg_rfa_wbuf u_wbuf (
          .clk(clk),
          .rst_n(rst_n),
          .init_valid(init_active),
          .init_set(init_set_q),
          .read_valid(valid_p0 && (bank_p0 == BANK)),
          .read_set(set_p0),
          .push_valid(push_p4 && (last_wr_bank_q == BANK)),
          .push_set(last_wr_set_q),
          .push_row(last_wr_row_q),
          .fwd_set(set_p1),
          .fwd_hit(bank_fwd_hit[b]),
          .fwd_row(bank_fwd_row[b]),
          .stay_set_p2(set_p2),
          .stay_set_p3(set_p3),
          .stay_p1(bank_stay_p1[b]),
          .stay_p2(bank_stay_p2[b]),
          .stay_p3(bank_stay_p3[b]),
          .leave_p1(bank_leave_p1[b]),
          .leave_p2(bank_leave_p2[b]),
          .leave_p3(bank_leave_p3[b]),
          .drain_fire(bank_drain[b]),
          .push_held(bank_push_held[b]),
          .count(bank_count[b]),
          .ram_enable(ram_enable),
          .ram_write(ram_write),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata)
      );

      aeg_ram_sp_256x768 u_ram (
          .clk(clk),
          .enable(ram_enable),
          .write(ram_write),
          .addr(ram_addr),
          .wdata(ram_wdata),
          .rdata(bank_rdata[b])
      );

      // ops in p1 to p3 and a p4 write hold a write buffer entry in reserve,
      // except an op in p2 to p4 whose set has an entry, or an op in p2 whose
      // set the p4 write is writing. the set compares are registered a stage
      // ahead to keep them off the grant path, with the drain candidate apart,
      // because whether it drains is known only at the grant.
      reg stay_p2_q;
      reg stay_p3_q;
      reg stay_p4_q;
      reg leave_p2_q;
      reg leave_p3_q;
      reg leave_p4_q;
      reg drained_q;
      wire held_p2 = stay_p2_q || (leave_p2_q && !drained_q);
      wire held_p3 = stay_p3_q || (leave_p3_q && !drained_q);
      wire held_p4 = stay_p4_q || (leave_p4_q && !drained_q);
      wire push_here = push_p4 && (last_wr_bank_q == BANK);
      wire new_p1 = valid_p1 && (bank_p1 == BANK);
      wire new_p2 = valid_p2 && (bank_p2 == BANK) && !held_p2 && !(push_here && same_p2_p4_q);
      wire new_p3 = valid_p3 && (bank_p3 == BANK) && !held_p3;
      wire new_p4 = push_here && !held_p4;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stay_p2_q  <= 1'b0;
          stay_p3_q  <= 1'b0;
          stay_p4_q  <= 1'b0;
          leave_p2_q <= 1'b0;
          leave_p3_q <= 1'b0;
          leave_p4_q <= 1'b0;
          drained_q  <= 1'b0;
        end else begin
          stay_p2_q  <= bank_stay_p1[b] || (push_here && (last_wr_set_q == set_p1));
          stay_p3_q  <= bank_stay_p2[b] || (push_here && (last_wr_set_q == set_p2));
          stay_p4_q  <= bank_stay_p3[b];
          leave_p2_q <= bank_leave_p1[b];
          leave_p3_q <= bank_leave_p2[b];
          leave_p4_q <= bank_leave_p3[b];
          drained_q  <= bank_drain[b];
        end
      end

      wire [LOAD_W-1:0] inflight = {{(LOAD_W - 1) {1'b0}}, new_p1} + {{(LOAD_W - 1) {1'b0}}, new_p2} +
          {{(LOAD_W - 1) {1'b0}}, new_p3} + {{(LOAD_W - 1) {1'b0}}, new_p4};
      assign bank_load[b] = {1'b0, bank_count[b]} + inflight;
      assign bank_full[b] = (bank_load[b] >= WBUF_ENTRIES);
    end
  endgenerate

  // an op in p2 and the p4 write of the same set in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_p2_p4_q <= 1'b0;
    end else begin
      same_p2_p4_q <= valid_p3 && (bank_p3 == bank_p1) && (set_p3 == set_p1);
    end
  end

  // p0 to p1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      from_req_p1 <= 1'b0;
      op_p1 <= {AEG_OP_W{1'b0}};
      filter_en_p1 <= 1'b0;
      way_mask_p1 <= {AEG_WAYS{1'b0}};
      members_p1 <= {AEG_SOCKS{1'b0}};
      epoch_p1 <= 1'b0;
      wake_p1 <= 1'b0;
    end else begin
      valid_p1 <= valid_p0;
      from_req_p1 <= src_ready[SRC_REQ];
      wake_p1 <= wake_set_p0 || biv_slot_freed;
      if (valid_p0) begin
        op_p1 <= op_p0;
        filter_en_p1 <= cfg_filter_en;
        way_mask_p1 <= cfg_way_mask;
        members_p1 <= cfg_members;
        epoch_p1 <= cfg_epoch;
      end
    end
  end

  // p1 macro row and tag compare
  // the p4 write reaches the write buffer only at the end of this cycle, so
  // an op three behind it takes the row from the p4 register
  wire last_wr_match_p1 = last_wr_valid_q && (last_wr_bank_q == bank_p1) && (last_wr_set_q == set_p1);
  wire [AEG_ROW_W-1:0] row_p1 = last_wr_match_p1 ? last_wr_row_q :
      (bank_fwd_hit[bank_p1] ? bank_fwd_row[bank_p1] : bank_rdata[bank_p1]);
  reg [AEG_WAYS-1:0] hit_p1;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      hit_p1[w] = (row_p1[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV) &&
          (row_p1[w*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W] == tag_p1);
    end
  end

  wire kill_p1 = rqt_cancel_p1 && from_req_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      op_p2 <= {AEG_OP_W{1'b0}};
      hit_p2 <= {AEG_WAYS{1'b0}};
      filter_en_p2 <= 1'b0;
      way_mask_p2 <= {AEG_WAYS{1'b0}};
      members_p2 <= {AEG_SOCKS{1'b0}};
      epoch_p2 <= 1'b0;
      wake_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1 && !kill_p1;
      wake_p2  <= wake_p1 || wake_set_p1 || biv_slot_freed;
      if (valid_p1) begin
        op_p2 <= op_p1;
        hit_p2 <= hit_p1;
        filter_en_p2 <= filter_en_p1;
        way_mask_p2 <= way_mask_p1;
        members_p2 <= members_p1;
        epoch_p2 <= epoch_p1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_p1) begin
      row_p2 <= row_p1;
      sum_p2 <= sum_p1;
    end
  end

  // p2 merge of the row written in the previous cycle
  wire last_wr_match_p2 = last_wr_valid_q && (last_wr_bank_q == bank_p2) && (last_wr_set_q == set_p2);
  wire [AEG_ROW_W-1:0] row_merged_p2 = last_wr_match_p2 ? last_wr_row_q : row_p2;
  reg [AEG_WAYS-1:0] last_wr_hit_p2;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      last_wr_hit_p2[w] =
          (last_wr_row_q[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV) &&
          (last_wr_row_q[w*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W] == tag_p2);
    end
  end

  wire sweep_p2 = (type_p2 == AEG_OP_SWP_WAY) || (type_p2 == AEG_OP_SWP_DEPART) ||
      (type_p2 == AEG_OP_SWP_FLUSH);
  wire [AEG_WAYS-1:0] hit_merged_p2 = sweep_p2 ? {AEG_WAYS{1'b0}} :
      (last_wr_match_p2 ? last_wr_hit_p2 : hit_p2);

  // p2 replacement ranking
  wire [AEG_WAYS-1:0] way_valid_p2;
  wire [AEG_WAYS-1:0] way_pres_p2;
  wire [AEG_WAYS*CNT_W-1:0] way_count_p2;
  wire [AEG_WAYS*AEG_WAYS-1:0] way_ahead_p2;

  aeg_rfa_rank u_rank (
      .sum_row(row_p1),
      .sum(sum_p1),
      .row(row_p2),
      .row_sum(sum_p2),
      .last_row(last_wr_row_q),
      .last_count(last_wr_count_p4),
      .last_sel(last_wr_match_p2),
      .way_valid(way_valid_p2),
      .way_pres(way_pres_p2),
      .way_count(way_count_p2),
      .way_ahead(way_ahead_p2)
  );

  // p2 searches in other units
  assign rfa_qry_valid_p2 = valid_p2;
  assign rfa_qry_type_p2  = type_p2;
  assign rfa_qry_addr_p2  = addr_p2;

  // the previous op's result is not yet recorded by rqt and biv, so add it here
  wire res_read = (rfa_res_type == AEG_OP_RD_SHARED) || (rfa_res_type == AEG_OP_RD_OWN);
  wire res_looked_up = rfa_res_valid && res_read && !rfa_res_retry && !rfa_res_park_slot;
  wire res_same_set_p2 = (rfa_res_addr[AEG_LA_BANK_LSB+:AEG_BANK_W] == bank_p2) &&
      (rfa_res_addr[AEG_LA_SET_LSB+:AEG_SET_W] == set_p2);
  wire [AEG_WAYS-1:0] res_way_mask = {{(AEG_WAYS - 1) {1'b0}}, 1'b1} << rfa_res_way;
  wire [AEG_WAYS-1:0] pin_merged_p2 = rqt_pin_mask_p2 |
      ((res_looked_up && res_same_set_p2) ? res_way_mask : {AEG_WAYS{1'b0}});
  wire res_learned = res_looked_up && (!rfa_res_hit || (rfa_res_rstate == AEG_RS_UNK));
  wire [AEG_WAYS-1:0] learn_merged_p2 = rqt_learn_mask_p2 |
      ((res_learned && res_same_set_p2) ? res_way_mask : {AEG_WAYS{1'b0}});
  wire line_busy_merged_p2 = rqt_line_busy_p2 || (res_looked_up && (rfa_res_addr == addr_p2));
  wire res_vic_match_p2 = rfa_res_valid && rfa_res_vic_valid && (rfa_res_vic_region == region_p2);
  wire slot_hit_merged_p2 = !sweep_p2 && (biv_slot_hit_p2 || res_vic_match_p2);
  wire [AEG_BIV_W-1:0] slot_idx_merged_p2 = biv_slot_hit_p2 ? biv_slot_idx_p2 : rfa_res_vic_slot;
  wire [AEG_LINES-1:0] slot_pres_merged_p2 = biv_slot_hit_p2 ? biv_slot_pres_p2 : rfa_res_vic_pres;

  // hit ways still Unknown, for the learning wait in p3
  reg [AEG_WAYS-1:0] unknown_hit_p2;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      unknown_hit_p2[w] = hit_merged_p2[w] &&
          (row_merged_p2[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] == AEG_RS_UNK);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
      op_p3 <= {AEG_OP_W{1'b0}};
      hit_p3 <= {AEG_WAYS{1'b0}};
      way_valid_p3 <= {AEG_WAYS{1'b0}};
      way_pres_p3 <= {AEG_WAYS{1'b0}};
      way_ahead_p3 <= {(AEG_WAYS * AEG_WAYS) {1'b0}};
      pin_p3 <= {AEG_WAYS{1'b0}};
      learn_p3 <= {AEG_WAYS{1'b0}};
      unknown_hit_p3 <= {AEG_WAYS{1'b0}};
      line_busy_p3 <= 1'b0;
      region_busy_p3 <= 1'b0;
      slot_hit_p3 <= 1'b0;
      slot_idx_p3 <= {AEG_BIV_W{1'b0}};
      filter_en_p3 <= 1'b0;
      way_mask_p3 <= {AEG_WAYS{1'b0}};
      members_p3 <= {AEG_SOCKS{1'b0}};
      epoch_p3 <= 1'b0;
      wake_p3 <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
      wake_p3  <= wake_p2 || wake_set_p2 || biv_slot_freed;
      if (valid_p2) begin
        op_p3 <= op_p2;
        hit_p3 <= hit_merged_p2;
        way_valid_p3 <= way_valid_p2;
        way_pres_p3 <= way_pres_p2;
        way_ahead_p3 <= way_ahead_p2;
        pin_p3 <= pin_merged_p2;
        learn_p3 <= learn_merged_p2;
        unknown_hit_p3 <= unknown_hit_p2;
        line_busy_p3 <= line_busy_merged_p2;
        region_busy_p3 <= rqt_region_busy_p2;
        slot_hit_p3 <= slot_hit_merged_p2;
        slot_idx_p3 <= slot_idx_merged_p2;
        filter_en_p3 <= filter_en_p2;
        way_mask_p3 <= way_mask_p2;
        members_p3 <= members_p2;
        epoch_p3 <= epoch_p2;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_p2) begin
      row_p3 <= row_merged_p2;
      count_p3 <= way_count_p2;
      slot_pres_p3 <= slot_pres_merged_p2;
    end
  end

  // a slot given to a victim stays claimed until biv_free_mask shows it busy
  reg [AEG_BIV_N-1:0] slot_claim_q[0:CLAIM_CYCLES-1];
  reg [AEG_BIV_N-1:0] slot_claimed;
  integer c;

  always @(*) begin
    slot_claimed = {AEG_BIV_N{1'b0}};
    for (c = 0; c < CLAIM_CYCLES; c = c + 1) begin
      slot_claimed = slot_claimed | slot_claim_q[c];
    end
  end

  wire [AEG_BIV_N-1:0] free_slots_p3 = biv_free_mask & ~slot_claimed;

  // set reservations
  wire block_p3;
  wire retry_pinned_p3;
  wire retry_p3;
  wire park_p3;
  wire swp_pinned_p3;
  wire slot_bar_p3;
  wire retry_slot_p3;
  wire [AEG_BIV_N-1:0] rsv_free_slots_p3 = slot_bar_p3 ? {AEG_BIV_N{1'b0}} : free_slots_p3;

  aeg_rfa_rsv u_rsv (
      .clk(clk),
      .rst_n(rst_n),
      .valid_p2(valid_p2),
      .type_p2(type_p2),
      .id_p2(op_p2[AEG_OP_ID_LSB+:AEG_RQT_W]),
      .bankset_p2({set_p2, bank_p2}),
      .valid_p1(valid_p1),
      .bankset_p1({set_p1, bank_p1}),
      .block_p3(block_p3),
      .hit_p3(|hit_p3),
      .slot_bar_p3(slot_bar_p3),
      .res_hold_q(rsv_hold),
      .valid_p3(valid_p3),
      .type_p3(type_p3),
      .id_p3(op_p3[AEG_OP_ID_LSB+:AEG_RQT_W]),
      .bankset_p3({set_p3, bank_p3}),
      .retry_pinned_p3(retry_pinned_p3),
      .retry_slot_p3(retry_slot_p3),
      .served_p3(!retry_p3 && !park_p3),
      .swp_pinned_p3(swp_pinned_p3),
      .slot_none_p3(rsv_free_slots_p3 == {AEG_BIV_N{1'b0}}),
      .wake_valid_q(rsv_wake_valid_q),
      .wake_bankset_q(rsv_wake_bankset_q),
      .wake_rd_q(rfa_rsv_wake_rd),
      .wake_id_q(rfa_rsv_wake_id)
  );

  // a filtered read that hits an Unknown entry waits for the tracker that is learning it
  wire learn_wait_p3 = read_p3 && filter_en_p3 && (|(unknown_hit_p3 & learn_p3));
  assign retry_slot_p3 = retry_p3 && !retry_pinned_p3 && !block_p3 && !learn_wait_p3;

  // p3 victim choice
  wire [AEG_WAYS-1:0] alloc_p3;
  wire vic_valid_p3;
  wire [AEG_WAYS-1:0] vic_way_p3;
  wire [AEG_BIV_W-1:0] vic_slot_p3;

  aeg_rfa_repl u_repl (
      .op_type(type_p3),
      .hit(|hit_p3),
      .slot_hit(slot_hit_p3),
      .block(block_p3),
      .learn_wait(learn_wait_p3),
      .way_mask(way_mask_p3),
      .pin_mask(pin_p3),
      .way_valid(way_valid_p3),
      .way_pres(way_pres_p3),
      .way_ahead(way_ahead_p3),
      .free_slots(rsv_free_slots_p3),
      .alloc(alloc_p3),
      .retry(retry_p3),
      .retry_pinned(retry_pinned_p3),
      .park(park_p3),
      .vic_valid(vic_valid_p3),
      .vic_way(vic_way_p3),
      .vic_slot(vic_slot_p3),
      .swp_pinned(swp_pinned_p3)
  );

  wire [AEG_BIV_N-1:0] vic_slot_mask_p3 = {{(AEG_BIV_N - 1) {1'b0}}, 1'b1} << vic_slot_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CLAIM_CYCLES; c = c + 1) begin
        slot_claim_q[c] <= {AEG_BIV_N{1'b0}};
      end
    end else begin
      slot_claim_q[0] <= (valid_p3 && vic_valid_p3) ? vic_slot_mask_p3 : {AEG_BIV_N{1'b0}};
      for (c = 1; c < CLAIM_CYCLES; c = c + 1) begin
        slot_claim_q[c] <= slot_claim_q[c-1];
      end
    end
  end

  // p3 next state in aeg_rse
  assign rfa_p3_op = op_p3;
  assign rfa_p3_row = row_p3;
  // a parked, refused or waiting read changes nothing
  assign rfa_p3_hit = (park_p3 || block_p3 || learn_wait_p3) ? {AEG_WAYS{1'b0}} : hit_p3;
  assign rfa_p3_alloc = alloc_p3;
  assign rfa_p3_filter_en = filter_en_p3;
  assign rfa_p3_members = members_p3;
  assign rfa_p3_line_busy = line_busy_p3;
  assign rfa_p3_region_busy = region_busy_p3;
  assign rfa_p3_slot_hit = slot_hit_p3;
  assign rfa_p3_slot_pres = slot_pres_p3;

  // p4 row write
  // an op that leaves its row unchanged still forwards it, which is safe
  // because the row is the newest view of its set. whether the row changed
  // is reduced in two steps across p3 and p4, to keep the wide compare off
  // the next-state path.
  reg [DIFF_N-1:0] diff_p3;
  integer d;

  always @(*) begin
    for (d = 0; d < DIFF_N; d = d + 1) begin
      diff_p3[d] = |(rse_row[d*DIFF_W+:DIFF_W] ^ row_p3[d*DIFF_W+:DIFF_W]);
    end
  end

  // the next state changes one presence bit of a way, except that an
  // allocation leaves one and an eviction none, so the count of the row
  // written follows from the old count without another adder tree
  reg [ AEG_WAYS-1:0] line_set_p3;
  reg [ AEG_WAYS-1:0] line_clear_p3;
  reg [AEG_LINES-1:0] old_pres;
  reg [AEG_LINES-1:0] new_pres;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      old_pres = row_p3[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES];
      new_pres = rse_row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES];
      line_set_p3[w] = |(new_pres & ~old_pres);
      line_clear_p3[w] = |(old_pres & ~new_pres);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_valid_q <= 1'b0;
      last_wr_write_q <= 1'b0;
      last_wr_diff_q  <= {DIFF_N{1'b0}};
      last_wr_bank_q  <= {AEG_BANK_W{1'b0}};
      last_wr_set_q   <= {AEG_SET_W{1'b0}};
    end else begin
      last_wr_valid_q <= valid_p3;
      last_wr_write_q <= valid_p3 && rse_row_write;
      if (valid_p3) begin
        last_wr_diff_q <= diff_p3;
        last_wr_bank_q <= bank_p3;
        last_wr_set_q  <= set_p3;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_p3) begin
      last_wr_row_q   <= rse_row;
      last_wr_base_q  <= count_p3;
      last_wr_alloc_q <= read_p3 ? alloc_p3 : {AEG_WAYS{1'b0}};
      last_wr_up_q    <= line_set_p3 & ~line_clear_p3;
      last_wr_down_q  <= line_clear_p3 & ~line_set_p3;
    end
  end

  // p4 presence counts
  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      if (last_wr_row_q[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] == AEG_RS_INV) begin
        last_wr_count_p4[w*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end else if (last_wr_alloc_q[w]) begin
        last_wr_count_p4[w*CNT_W+:CNT_W] = CNT_ONE;
      end else if (last_wr_up_q[w]) begin
        last_wr_count_p4[w*CNT_W+:CNT_W] = last_wr_base_q[w*CNT_W+:CNT_W] + CNT_ONE;
      end else if (last_wr_down_q[w]) begin
        last_wr_count_p4[w*CNT_W+:CNT_W] = last_wr_base_q[w*CNT_W+:CNT_W] - CNT_ONE;
      end else begin
        last_wr_count_p4[w*CNT_W+:CNT_W] = last_wr_base_q[w*CNT_W+:CNT_W];
      end
    end
  end

  // p3 result fields
  reg  [ AEG_RST_W-1:0] hit_state_p3;
  reg  [ AEG_SHR_W-1:0] hit_shr_p3;
  reg  [ AEG_TAG_W-1:0] vic_tag_p3;
  reg  [ AEG_LINES-1:0] vic_pres_p3;
  reg  [ AEG_WAY_W-1:0] way_index_p3;
  reg  [ AEG_SOCKS-1:0] hit_shr_sockets_p3;
  reg  [AEG_SOCK_W-1:0] port_socket;
  wire [  AEG_WAYS-1:0] way_sel_p3 = rfa_p3_hit | (read_p3 ? alloc_p3 : {AEG_WAYS{1'b0}});

  always @(*) begin
    hit_state_p3 = {AEG_RST_W{1'b0}};
    hit_shr_p3   = {AEG_SHR_W{1'b0}};
    vic_tag_p3   = {AEG_TAG_W{1'b0}};
    vic_pres_p3  = {AEG_LINES{1'b0}};
    way_index_p3 = {AEG_WAY_W{1'b0}};
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      if (hit_p3[w]) begin
        hit_state_p3 = hit_state_p3 | row_p3[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W];
        hit_shr_p3   = hit_shr_p3 | row_p3[w*AEG_ENT_W+AEG_ENT_SHR_LSB+:AEG_SHR_W];
      end
      if (vic_way_p3[w]) begin
        vic_tag_p3  = vic_tag_p3 | row_p3[w*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W];
        vic_pres_p3 = vic_pres_p3 | row_p3[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES];
      end
      if (way_sel_p3[w]) begin
        way_index_p3 = way_index_p3 | w[AEG_WAY_W-1:0];
      end
    end
    hit_shr_sockets_p3 = {AEG_SOCKS{1'b0}};
    for (p = 0; p < SHR_PORTS; p = p + 1) begin
      port_socket = p[AEG_SOCK_W-1:0] + {{(AEG_SOCK_W - 1) {1'b0}}, (p[AEG_SOCK_W-1:0] >= socket_id)};
      hit_shr_sockets_p3[port_socket] = hit_shr_p3[p];
    end
  end

  wire sweep_p3 = (type_p3 == AEG_OP_SWP_WAY) || (type_p3 == AEG_OP_SWP_DEPART) ||
      (type_p3 == AEG_OP_SWP_FLUSH);

  // result bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfa_res_valid <= 1'b0;
      rfa_res_type <= AEG_OP_NONE;
      rfa_res_id <= {AEG_RQT_W{1'b0}};
      rfa_res_addr <= {AEG_LINE_W{1'b0}};
      rfa_res_soc <= {AEG_SOCK_W{1'b0}};
      rfa_res_hit <= 1'b0;
      rfa_res_way <= {AEG_WAY_W{1'b0}};
      rfa_res_retry <= 1'b0;
      rfa_res_park_slot <= 1'b0;
      rfa_res_wake <= 1'b0;
      rfa_res_sset <= {AEG_SOCKS{1'b0}};
      rfa_res_rstate <= AEG_RS_INV;
      rfa_res_rshr <= {AEG_SOCKS{1'b0}};
      rfa_res_epoch <= 1'b0;
      rfa_res_filter_en <= 1'b0;
      rfa_res_line_pres <= 1'b0;
      rfa_res_region_pres <= 1'b0;
      rfa_res_slot_hit <= 1'b0;
      rfa_res_slot <= {AEG_BIV_W{1'b0}};
      rfa_res_vic_valid <= 1'b0;
      rfa_res_vic_slot <= {AEG_BIV_W{1'b0}};
      rfa_res_vic_region <= {AEG_REGION_W{1'b0}};
      rfa_res_swp_pinned <= 1'b0;
    end else begin
      rfa_res_valid <= valid_p3;
      if (valid_p3) begin
        rfa_res_type <= type_p3;
        rfa_res_id <= op_p3[AEG_OP_ID_LSB+:AEG_RQT_W];
        rfa_res_addr <= addr_p3;
        rfa_res_soc <= op_p3[AEG_OP_SOC_LSB+:AEG_SOCK_W];
        rfa_res_way <= way_index_p3;
        rfa_res_sset <= rse_sset;
        rfa_res_rstate <= hit_state_p3;
        rfa_res_rshr <= hit_shr_sockets_p3;
        rfa_res_epoch <= epoch_p3;
        rfa_res_filter_en <= filter_en_p3;
        rfa_res_slot <= slot_idx_p3;
        rfa_res_vic_slot <= vic_slot_p3;
        rfa_res_vic_region <= {vic_tag_p3, set_p3, bank_p3};
      end

      // flags read low between results
      rfa_res_hit <= valid_p3 && (|rfa_p3_hit);
      rfa_res_retry <= valid_p3 && retry_p3;
      rfa_res_park_slot <= valid_p3 && park_p3;
      rfa_res_wake <= valid_p3 && (wake_p3 || wake_set_p3 || biv_slot_freed);
      rfa_res_line_pres <= valid_p3 && rse_line_pres;
      rfa_res_region_pres <= valid_p3 && rse_region_pres;
      rfa_res_slot_hit <= valid_p3 && slot_hit_p3 && !sweep_p3;
      rfa_res_vic_valid <= valid_p3 && vic_valid_p3;
      rfa_res_swp_pinned <= valid_p3 && swp_pinned_p3;
    end
  end

  always @(posedge clk) begin
    if (valid_p3) begin
      rfa_res_vic_pres <= vic_pres_p3;
    end
  end

endmodule
