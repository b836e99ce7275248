module fv_rfa_row (
    input logic clk,
    input logic [9:0] watch,
    input logic [767:0] other[0:3],
    input logic [1:0] socket_id,
    input logic cfg_filter_en,
    input logic [7:0] cfg_way_mask,
    input logic [3:0] cfg_members,
    input logic cfg_epoch,
    input logic rqt_mrg_valid,
    input logic [66:0] rqt_mrg_op,
    input logic snp_op_valid,
    input logic [66:0] snp_op,
    input logic rqt_req_op_valid,
    input logic [66:0] rqt_req_op,
    input logic rqt_rpl_valid,
    input logic [66:0] rqt_rpl_op,
    input logic biv_swp_valid,
    input logic [66:0] biv_swp_op,
    input logic rqt_cancel_p1,
    input logic [7:0] rqt_pin_mask_p2,
    input logic [7:0] rqt_learn_mask_p2,
    input logic rqt_line_busy_p2,
    input logic rqt_region_busy_p2,
    input logic biv_slot_hit_p2,
    input logic [1:0] biv_slot_idx_p2,
    input logic [63:0] biv_slot_pres_p2,
    input logic [3:0] biv_free_mask,
    input logic rqt_wake_valid,
    input logic [1:0] rqt_wake_bank,
    input logic [7:0] rqt_wake_set,
    input logic biv_slot_freed,
    input logic [767:0] rse_row,
    input logic rse_row_write,
    input logic [3:0] rse_sset,
    input logic rse_line_pres,
    input logic rse_region_pres,
    input logic rse_changed
);

`ifdef WALK
  // the run starts where the initialization walk ends, with the watched row
  // zero, the pipeline and write buffers empty, and the rest free
  wire rst_n = 1'b1;
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;
`else
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;
`endif

  logic rfa_init_done;
  logic rfa_mrg_ready;
  logic rfa_snp_op_ready;
  logic rfa_req_op_ready;
  logic rfa_rpl_ready;
  logic rfa_swp_ready;
  logic rfa_qry_valid_p2;
  logic [3:0] rfa_qry_type_p2;
  logic [41:0] rfa_qry_addr_p2;
  logic rfa_rsv_wake_valid;
  logic [1:0] rfa_rsv_wake_bank;
  logic [7:0] rfa_rsv_wake_set;
  logic rfa_rsv_wake_rd;
  logic [6:0] rfa_rsv_wake_id;
  logic [66:0] rfa_p3_op;
  logic [767:0] rfa_p3_row;
  logic [7:0] rfa_p3_hit;
  logic [7:0] rfa_p3_alloc;
  logic rfa_p3_filter_en;
  logic [3:0] rfa_p3_members;
  logic rfa_p3_line_busy;
  logic rfa_p3_region_busy;
  logic rfa_p3_slot_hit;
  logic [63:0] rfa_p3_slot_pres;
  logic rfa_res_valid;
  logic [3:0] rfa_res_type;
  logic [6:0] rfa_res_id;
  logic [41:0] rfa_res_addr;
  logic [1:0] rfa_res_soc;
  logic rfa_res_hit;
  logic [2:0] rfa_res_way;
  logic rfa_res_retry;
  logic rfa_res_park_slot;
  logic rfa_res_wake;
  logic [3:0] rfa_res_sset;
  logic [1:0] rfa_res_rstate;
  logic [3:0] rfa_res_rshr;
  logic rfa_res_epoch;
  logic rfa_res_filter_en;
  logic rfa_res_line_pres;
  logic rfa_res_region_pres;
  logic rfa_res_slot_hit;
  logic [1:0] rfa_res_slot;
  logic rfa_res_vic_valid;
  logic [1:0] rfa_res_vic_slot;
  logic [35:0] rfa_res_vic_region;
  logic [63:0] rfa_res_vic_pres;
  logic rfa_res_swp_pinned;

  aeg_rfa u_rfa (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_filter_en(cfg_filter_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_members(cfg_members),
      .cfg_epoch(cfg_epoch),
      .rqt_mrg_valid(rqt_mrg_valid),
      .rfa_mrg_ready(rfa_mrg_ready),
      .rqt_mrg_op(rqt_mrg_op),
      .snp_op_valid(snp_op_valid),
      .rfa_snp_op_ready(rfa_snp_op_ready),
      .snp_op(snp_op),
      .rqt_req_op_valid(rqt_req_op_valid),
      .rfa_req_op_ready(rfa_req_op_ready),
      .rqt_req_op(rqt_req_op),
      .rqt_rpl_valid(rqt_rpl_valid),
      .rfa_rpl_ready(rfa_rpl_ready),
      .rqt_rpl_op(rqt_rpl_op),
      .biv_swp_valid(biv_swp_valid),
      .rfa_swp_ready(rfa_swp_ready),
      .biv_swp_op(biv_swp_op),
      .rqt_cancel_p1(rqt_cancel_p1),
      .rfa_qry_valid_p2(rfa_qry_valid_p2),
      .rfa_qry_type_p2(rfa_qry_type_p2),
      .rfa_qry_addr_p2(rfa_qry_addr_p2),
      .rqt_pin_mask_p2(rqt_pin_mask_p2),
      .rqt_learn_mask_p2(rqt_learn_mask_p2),
      .rqt_line_busy_p2(rqt_line_busy_p2),
      .rqt_region_busy_p2(rqt_region_busy_p2),
      .biv_slot_hit_p2(biv_slot_hit_p2),
      .biv_slot_idx_p2(biv_slot_idx_p2),
      .biv_slot_pres_p2(biv_slot_pres_p2),
      .biv_free_mask(biv_free_mask),
      .rqt_wake_valid(rqt_wake_valid),
      .rqt_wake_bank(rqt_wake_bank),
      .rqt_wake_set(rqt_wake_set),
      .biv_slot_freed(biv_slot_freed),
      .rfa_rsv_wake_valid(rfa_rsv_wake_valid),
      .rfa_rsv_wake_bank(rfa_rsv_wake_bank),
      .rfa_rsv_wake_set(rfa_rsv_wake_set),
      .rfa_rsv_wake_rd(rfa_rsv_wake_rd),
      .rfa_rsv_wake_id(rfa_rsv_wake_id),
      .rfa_p3_op(rfa_p3_op),
      .rfa_p3_row(rfa_p3_row),
      .rfa_p3_hit(rfa_p3_hit),
      .rfa_p3_alloc(rfa_p3_alloc),
      .rfa_p3_filter_en(rfa_p3_filter_en),
      .rfa_p3_members(rfa_p3_members),
      .rfa_p3_line_busy(rfa_p3_line_busy),
      .rfa_p3_region_busy(rfa_p3_region_busy),
      .rfa_p3_slot_hit(rfa_p3_slot_hit),
      .rfa_p3_slot_pres(rfa_p3_slot_pres),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write),
      .rse_sset(rse_sset),
      .rse_line_pres(rse_line_pres),
      .rse_region_pres(rse_region_pres),
      .rse_changed(rse_changed),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_id(rfa_res_id),
      .rfa_res_addr(rfa_res_addr),
      .rfa_res_soc(rfa_res_soc),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_way(rfa_res_way),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_wake(rfa_res_wake),
      .rfa_res_sset(rfa_res_sset),
      .rfa_res_rstate(rfa_res_rstate),
      .rfa_res_rshr(rfa_res_rshr),
      .rfa_res_epoch(rfa_res_epoch),
      .rfa_res_filter_en(rfa_res_filter_en),
      .rfa_res_line_pres(rfa_res_line_pres),
      .rfa_res_region_pres(rfa_res_region_pres),
      .rfa_res_slot_hit(rfa_res_slot_hit),
      .rfa_res_slot(rfa_res_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_vic_slot(rfa_res_vic_slot),
      .rfa_res_vic_region(rfa_res_vic_region),
      .rfa_res_vic_pres(rfa_res_vic_pres),
      .rfa_res_swp_pinned(rfa_res_swp_pinned)
  );

  // the watched set and bank
  wire [7:0] watch_set = watch[9:2];
  wire [1:0] watch_bank = watch[1:0];

  aeg_rfa_row_sva #(
      .ALL(0)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .watch_key(watch),
      .valid_p3(u_rfa.valid_p3),
      .key_p3({u_rfa.set_p3, u_rfa.bank_p3}),
      .row_p3(rfa_p3_row),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write)
  );

  // the strap and the watched key hold still, and the state engine leaves a
  // row unchanged unless it writes
  logic [1:0] socket_q;
  logic [9:0] watch_q;

  always_ff @(posedge clk) begin
    socket_q <= socket_id;
    watch_q  <= watch;
  end

  always @* begin
    if (rst_n) begin
      assume (socket_id == socket_q);
      assume (watch == watch_q);
      assume (!u_rfa.valid_p3 || rse_row_write || rse_row == rfa_p3_row);
    end
  end

  // rows carry one free bit in each of the sixteen chunks that the write
  // compares, which the datapath moves and compares like any other bit
  localparam logic [767:0] DATA = {16{48'd1}};

  always @* begin
    assume ((rse_row & ~DATA) == '0);
    for (int k = 0; k < 4; k++) begin
      assume ((other[k] & ~DATA) == '0);
    end
  end

  // the row left before the last op of the watched set
  logic [767:0] before_q;

  always_ff @(posedge clk) begin
    if (u_sva.watched) begin
      before_q <= u_sva.expect_p3;
    end
  end

  wire watch_p4 = u_rfa.last_wr_valid_q && u_rfa.last_wr_bank_q == watch_bank &&
      u_rfa.last_wr_set_q == watch_set;
  wire [767:0] stored = watch_p4 ? before_q : u_sva.expect_p3;
  wire walked = u_rfa.init_done_q || u_rfa.init_set_q > watch_set;
  wire watch_p1 = u_rfa.valid_p1 && u_rfa.bank_p1 == watch_bank && u_rfa.set_p1 == watch_set;
  wire watch_p2 = u_rfa.valid_p2 && u_rfa.bank_p2 == watch_bank && u_rfa.set_p2 == watch_set;
  wire watch_p3 = u_rfa.valid_p3 && u_rfa.bank_p3 == watch_bank && u_rfa.set_p3 == watch_set;

  // induction helpers: the rows of watched ops in p1, p2 and p4, the write
  // buffer entry and the macro row of the watched set agree with the shadow,
  // and an op never follows one of its own set. the walk run needs none.
`ifdef WALK
  localparam HELP = 0;
`else
  localparam HELP = 1;
`endif

  always @* begin
    if (rst_n && HELP) begin
      assert (!(u_rfa.valid_p1 && u_rfa.valid_p2 && u_rfa.bank_p1 == u_rfa.bank_p2 &&
          u_rfa.set_p1 == u_rfa.set_p2));
      assert (!(watch_p2 && watch_p3));
      assert (!watch_p1 || watch_p3 || u_rfa.row_p1 == u_sva.expect_p3);
      assert (!watch_p2 || u_rfa.row_merged_p2 == u_sva.expect_p3);
      assert (!watch_p4 || u_rfa.last_wr_row_q == u_sva.expect_p3);
      assert (!u_rfa.valid_p2 || (u_rfa.row_p2 & ~DATA) == '0);
      assert (!u_rfa.valid_p3 || (u_rfa.row_p3 & ~DATA) == '0);
      assert (!u_rfa.last_wr_valid_q || (u_rfa.last_wr_row_q & ~DATA) == '0);
      assert (!u_sva.seen_q[0] || (u_sva.shadow_q[0] & ~DATA) == '0);
      assert (!watch_p4 || (before_q & ~DATA) == '0);
      assert (u_rfa.init_done_q || !(u_rfa.valid_p1 || u_rfa.valid_p2 || u_rfa.valid_p3 ||
          u_rfa.last_wr_valid_q || u_sva.seen_q != '0));
    end
  end

`ifdef WALK
  always @* begin
    if (first_q) begin
      assume (u_rfa.init_done_q);
      assume (!u_rfa.valid_p1 && !u_rfa.valid_p2 && !u_rfa.valid_p3);
      assume (!u_rfa.last_wr_valid_q && !u_rfa.last_wr_write_q && !u_rfa.same_p2_p4_q);
      assume (u_sva.seen_q == '0);
    end
  end
`endif

  genvar b;
  genvar e;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      wire [3:0] valid = u_rfa.g_bank[b].u_wbuf.valid_q;
      wire [7:0] set[0:3];
      wire [767:0] row[0:3];
      wire [3:0] match;

      for (e = 0; e < 4; e = e + 1) begin : g_entry
        assign set[e] = u_rfa.g_bank[b].u_wbuf.set_q[e];
        assign row[e] = u_rfa.g_bank[b].u_wbuf.row_q[e];
        assign match[e] = valid[e] && set[e] == watch_set;
      end

      always @* begin
        assume (u_rfa.g_bank[b].u_ram.watch == watch_set);
        assume (u_rfa.g_bank[b].u_ram.other == other[b]);
        if (rst_n && HELP) begin
          assert (u_rfa.bank_load[b] <= 4'd4);
          assert (u_rfa.init_done_q || valid == '0);
          assert (!walked || (u_rfa.g_bank[b].u_ram.row_q & ~DATA) == '0);
          assert (!walked || !u_rfa.g_bank[b].u_ram.hit_q ||
              (u_rfa.g_bank[b].u_ram.data_q & ~DATA) == '0);
          if (b == watch_bank && walked) begin
            assert ((match & (match - 1'b1)) == '0);
            assert (match != '0 || u_rfa.g_bank[b].u_ram.row_q == stored);
          end
        end
      end

`ifdef WALK
      always @* begin
        if (first_q) begin
          assume (valid == '0);
          assume (!u_rfa.g_bank[b].stay_p2_q && !u_rfa.g_bank[b].stay_p3_q && !u_rfa.g_bank[b].stay_p4_q);
          assume (!u_rfa.g_bank[b].leave_p2_q && !u_rfa.g_bank[b].leave_p3_q && !u_rfa.g_bank[b].leave_p4_q);
          assume (!u_rfa.g_bank[b].drained_q && !u_rfa.g_bank[b].u_ram.hit_q);
          assume (u_rfa.g_bank[b].u_ram.row_q == '0);
        end
      end
`endif

      for (e = 0; e < 4; e = e + 1) begin : g_check
        always @* begin
          if (rst_n && HELP && valid[e]) begin
            assert ((row[e] & ~DATA) == '0);
          end
          if (rst_n && HELP && b == watch_bank && match[e]) begin
            assert (row[e] == stored);
          end
        end
      end
    end
  endgenerate

endmodule
