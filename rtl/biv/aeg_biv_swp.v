module aeg_biv_swp (
    input wire clk,
    input wire rst_n,
    input wire rfa_init_done,

    // sweep starts
    input wire cfg_swp_way_start,
    input wire cfg_swp_depart_start,
    input wire [1:0] cfg_swp_depart_socket,
    input wire cfg_swp_flush_start,
    output wire biv_swp_busy,
    output wire [10:0] biv_swp_progress,

    // sweep ops
    output wire biv_swp_valid,
    input wire rfa_swp_ready,
    output wire [66:0] biv_swp_op,

    // sweep results
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    input wire [9:0] rfa_res_set,
    input wire rfa_res_swp_pinned
);

  // shared definitions, each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // bank and set of a sweep op, bank in the low bits
  localparam WALK_W = AEG_SET_W + AEG_BANK_W;
  localparam [WALK_W:0] WALK_SETS = AEG_BANKS * AEG_SETS;
  localparam WALK_LSB = AEG_LA_BANK_LSB;

  // revisit queue for sets met pinned
  localparam RV_DEPTH = 16;
  localparam RV_ADDR_W = 4;
  localparam [RV_ADDR_W+1:0] RV_LIMIT = RV_DEPTH;
  localparam STAMP_W = 8;
  localparam [STAMP_W-1:0] RV_DELAY = 32;

  integer i;

  // queued starts
  reg pend_way_q;
  reg pend_flush_q;
  reg [AEG_SOCKS-1:0] pend_depart_q;

  reg active_q;
  reg [AEG_OPT_W-1:0] act_type_q;
  reg [AEG_SOCK_W-1:0] act_soc_q;
  reg [WALK_W:0] walk_q;
  reg [WALK_W:0] done_q;
  reg [RV_ADDR_W:0] inflight_q;
  reg [STAMP_W-1:0] timer_q;

  reg depart_any;
  reg [AEG_SOCK_W-1:0] depart_pick;
  always @(*) begin
    depart_any  = 1'b0;
    depart_pick = {AEG_SOCK_W{1'b0}};
    for (i = AEG_SOCKS - 1; i >= 0; i = i - 1) begin
      if (pend_depart_q[i]) begin
        depart_any  = 1'b1;
        depart_pick = i[AEG_SOCK_W-1:0];
      end
    end
  end

  wire pend_any = pend_way_q | depart_any | pend_flush_q;
  wire start = rfa_init_done & ~active_q & pend_any;
  wire start_way = start & pend_way_q;
  wire start_depart = start & ~pend_way_q & depart_any;
  wire start_flush = start & ~pend_way_q & ~depart_any;

  reg [AEG_SOCKS-1:0] depart_set;
  reg [AEG_SOCKS-1:0] depart_clr;
  always @(*) begin
    depart_set = {AEG_SOCKS{1'b0}};
    depart_clr = {AEG_SOCKS{1'b0}};
    depart_set[cfg_swp_depart_socket] = cfg_swp_depart_start;
    depart_clr[depart_pick] = start_depart;
  end

  // revisit queue
  reg [WALK_W-1:0] rv_set_q[0:RV_DEPTH-1];
  reg [STAMP_W-1:0] rv_stamp_q[0:RV_DEPTH-1];
  reg [RV_ADDR_W-1:0] rv_wr_q;
  reg [RV_ADDR_W-1:0] rv_rd_q;
  reg [RV_ADDR_W:0] rv_count_q;

  wire res_swp = rfa_res_valid & ((rfa_res_type == AEG_OP_SWP_WAY) |
      (rfa_res_type == AEG_OP_SWP_DEPART) | (rfa_res_type == AEG_OP_SWP_FLUSH));
  wire rv_push = res_swp & rfa_res_swp_pinned;
  wire res_done = res_swp & ~rfa_res_swp_pinned;

  wire [STAMP_W-1:0] rv_age = timer_q - rv_stamp_q[rv_rd_q];
  wire rv_ready = (rv_count_q != {(RV_ADDR_W + 1) {1'b0}}) & (rv_age >= RV_DELAY);
  wire [RV_ADDR_W+1:0] rv_claimed = {1'b0, rv_count_q} + {1'b0, inflight_q};
  wire walk_left = (walk_q != WALK_SETS);
  wire walk_ready = walk_left & (rv_claimed < RV_LIMIT);

  // op output
  reg out_valid_q;
  reg [WALK_W-1:0] out_set_q;
  wire load_en = active_q & (~out_valid_q | rfa_swp_ready);
  wire load_rv = load_en & rv_ready;
  wire load_walk = load_en & ~rv_ready & walk_ready;
  wire load = load_rv | load_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (rfa_swp_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_rv) begin
      out_set_q <= rv_set_q[rv_rd_q];
    end else if (load_walk) begin
      out_set_q <= walk_q[WALK_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rv_push) begin
      rv_set_q[rv_wr_q]   <= rfa_res_set;
      rv_stamp_q[rv_wr_q] <= timer_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_wr_q    <= {RV_ADDR_W{1'b0}};
      rv_rd_q    <= {RV_ADDR_W{1'b0}};
      rv_count_q <= {(RV_ADDR_W + 1) {1'b0}};
    end else begin
      if (rv_push) begin
        rv_wr_q <= rv_wr_q + {{(RV_ADDR_W - 1) {1'b0}}, 1'b1};
      end
      if (load_rv) begin
        rv_rd_q <= rv_rd_q + {{(RV_ADDR_W - 1) {1'b0}}, 1'b1};
      end
      if (rv_push && !load_rv) begin
        rv_count_q <= rv_count_q + {{RV_ADDR_W{1'b0}}, 1'b1};
      end else if (load_rv && !rv_push) begin
        rv_count_q <= rv_count_q - {{RV_ADDR_W{1'b0}}, 1'b1};
      end
    end
  end

  // sweep control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_way_q    <= 1'b0;
      pend_flush_q  <= 1'b0;
      pend_depart_q <= {AEG_SOCKS{1'b0}};
      active_q      <= 1'b0;
      act_type_q    <= AEG_OP_NONE;
      act_soc_q     <= {AEG_SOCK_W{1'b0}};
      walk_q        <= {(WALK_W + 1) {1'b0}};
      done_q        <= {(WALK_W + 1) {1'b0}};
      inflight_q    <= {(RV_ADDR_W + 1) {1'b0}};
      timer_q       <= {STAMP_W{1'b0}};
    end else begin
      timer_q       <= timer_q + {{(STAMP_W - 1) {1'b0}}, 1'b1};
      pend_way_q    <= (pend_way_q & ~start_way) | cfg_swp_way_start;
      pend_flush_q  <= (pend_flush_q & ~start_flush) | cfg_swp_flush_start;
      pend_depart_q <= (pend_depart_q & ~depart_clr) | depart_set;

      if (start) begin
        active_q <= 1'b1;
        walk_q   <= {(WALK_W + 1) {1'b0}};
        done_q   <= {(WALK_W + 1) {1'b0}};
        if (start_way) begin
          act_type_q <= AEG_OP_SWP_WAY;
          act_soc_q  <= {AEG_SOCK_W{1'b0}};
        end else if (start_depart) begin
          act_type_q <= AEG_OP_SWP_DEPART;
          act_soc_q  <= depart_pick;
        end else begin
          act_type_q <= AEG_OP_SWP_FLUSH;
          act_soc_q  <= {AEG_SOCK_W{1'b0}};
        end
      end else begin
        if (load_walk) begin
          walk_q <= walk_q + {{WALK_W{1'b0}}, 1'b1};
        end
        if (res_done) begin
          done_q <= done_q + {{WALK_W{1'b0}}, 1'b1};
        end
        if (done_q == WALK_SETS) begin
          active_q <= 1'b0;
        end
      end

      if (load && !res_swp) begin
        inflight_q <= inflight_q + {{RV_ADDR_W{1'b0}}, 1'b1};
      end else if (res_swp && !load) begin
        inflight_q <= inflight_q - {{RV_ADDR_W{1'b0}}, 1'b1};
      end
    end
  end

  reg [AEG_OP_W-1:0] op;
  always @(*) begin
    op = {AEG_OP_W{1'b0}};
    op[AEG_OP_TYPE_LSB+:AEG_OPT_W] = act_type_q;
    op[AEG_OP_ADDR_LSB+WALK_LSB+:WALK_W] = out_set_q;
    op[AEG_OP_SOC_LSB+:AEG_SOCK_W] = act_soc_q;
  end

  assign biv_swp_valid = out_valid_q;
  assign biv_swp_op = op;
  assign biv_swp_busy = active_q | pend_any;
  assign biv_swp_progress = done_q;

endmodule
