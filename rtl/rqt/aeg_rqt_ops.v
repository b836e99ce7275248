module aeg_rqt_ops #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter SOCKS = 4,
    parameter OP_W = 67
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,

    // tracker fields
    input wire [N*LINE_W-1:0] trk_addr,
    input wire [N*2-1:0] trk_kind,
    input wire [N-1:0] trk_own,
    input wire [N*SOCKS-1:0] trk_sset,
    input wire [N*SOCKS-1:0] trk_mpres,
    input wire [N*SOCKS-1:0] trk_obs,
    input wire [N-1:0] trk_fix,

    // first lookups
    input wire [N-1:0] req_cand,
    input wire spec_rd_valid,
    input wire [ID_W-1:0] spec_rd_id,
    input wire spec_rd_own,
    input wire [LINE_W-1:0] spec_rd_addr,
    input wire spec_wb_valid,
    input wire [ID_W-1:0] spec_wb_id,
    input wire spec_wb_dirty,
    input wire [LINE_W-1:0] spec_wb_addr,
    output wire req_valid,
    input wire req_ready,
    output wire [OP_W-1:0] req_op,
    output wire [N-1:0] req_offer,
    output wire req_offer_go,
    output wire spec_offer,
    output wire req_fire,
    output wire [ID_W-1:0] req_fire_id,

    // re-entries after retry
    input wire [N-1:0] rpl_cand,
    output wire rpl_valid,
    input wire rpl_ready,
    output wire [OP_W-1:0] rpl_op,
    output wire [N-1:0] rpl_load,
    output wire rpl_fire,
    output wire [ID_W-1:0] rpl_fire_id,

    // probe merges
    input wire [N-1:0] mrg_cand,
    output wire mrg_valid,
    input wire mrg_ready,
    output wire [OP_W-1:0] mrg_op,
    output wire [N-1:0] mrg_load
);

  `include "aeg_defs.vh"

  localparam [1:0] KIND_RD = 2'd0;
  localparam [1:0] KIND_WB = 2'd1;

  function [OP_W-1:0] op_record;
    input [AEG_OPT_W-1:0] op_type;
    input [LINE_W-1:0] addr;
    input [ID_W-1:0] id;
    input [1:0] soc;
    input [SOCKS-1:0] mset;
    input [SOCKS-1:0] mpres;
    input [SOCKS-1:0] mobs;
    begin
      op_record = {OP_W{1'b0}};
      op_record[AEG_OP_TYPE_LSB+:AEG_OPT_W] = op_type;
      op_record[AEG_OP_ADDR_LSB+:LINE_W] = addr;
      op_record[AEG_OP_ID_LSB+:ID_W] = id;
      op_record[AEG_OP_SOC_LSB+:2] = soc;
      op_record[AEG_OP_MSET_LSB+:SOCKS] = mset;
      op_record[AEG_OP_MPRES_LSB+:SOCKS] = mpres;
      op_record[AEG_OP_MOBS_LSB+:SOCKS] = mobs;
    end
  endfunction

  function [AEG_OPT_W-1:0] lookup_type;
    input [1:0] kind;
    input own;
    begin
      if (kind == KIND_RD) begin
        lookup_type = own ? AEG_OP_RD_OWN : AEG_OP_RD_SHARED;
      end else if (kind == KIND_WB) begin
        lookup_type = own ? AEG_OP_WB_DIRTY : AEG_OP_EVICT_CLEAN;
      end else begin
        lookup_type = AEG_OP_NONE;
      end
    end
  endfunction

  localparam [SOCKS-1:0] NO_SOCKS = {SOCKS{1'b0}};

  // per-tracker records for the one-hot picks
  localparam REC_W = LINE_W + 3 * SOCKS + 4;

  wire [N*REC_W-1:0] trk_rec;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_rec
      assign trk_rec[i*REC_W+:REC_W] = {
        trk_addr[i*LINE_W+:LINE_W],
        trk_sset[i*SOCKS+:SOCKS],
        trk_mpres[i*SOCKS+:SOCKS],
        trk_obs[i*SOCKS+:SOCKS],
        trk_kind[i*2+:2],
        trk_own[i],
        trk_fix[i]
      };
    end
  endgenerate

  function [REC_W-1:0] select;
    input [N*REC_W-1:0] rec;
    input [N-1:0] onehot;
    integer k;
    begin
      select = {REC_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        select = select | (rec[k*REC_W+:REC_W] & {REC_W{onehot[k]}});
      end
    end
  endfunction

  localparam REC_OWN = 1;
  localparam REC_KIND = 2;
  localparam REC_OBS = 4;
  localparam REC_MPRES = REC_OBS + SOCKS;
  localparam REC_SSET = REC_MPRES + SOCKS;
  localparam REC_ADDR = REC_SSET + SOCKS;

  // candidates are registered, less the one taken in the same cycle
  wire [N-1:0] req_load;
  reg [N-1:0] req_ready_q;
  reg [N-1:0] rpl_ready_q;
  reg [N-1:0] mrg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= {N{1'b0}};
      rpl_ready_q <= {N{1'b0}};
      mrg_ready_q <= {N{1'b0}};
    end else begin
      req_ready_q <= req_cand & ~req_load;
      rpl_ready_q <= rpl_cand & ~rpl_load;
      mrg_ready_q <= mrg_cand & ~mrg_load;
    end
  end

  // first lookups
  reg req_valid_q;
  reg [OP_W-1:0] req_op_q;
  reg [ID_W-1:0] req_id_q;
  reg starve_q;

  wire req_take = req_valid_q && req_ready;
  wire req_free = !req_valid_q || req_take;

  wire req_any;
  wire [ID_W-1:0] req_pick;
  wire [N-1:0] req_pick_oh;

  // a new read or writeback takes the register unless a starved candidate holds it.
  // the candidate pick comes from registers and goes only by the late acceptances.
  wire pick_go = starve_q || (!spec_rd_valid && !spec_wb_valid);
  wire pick_cand = req_free && req_any && pick_go;
  wire spec_free = req_free && !(req_any && starve_q);
  wire pick_rd = spec_rd_valid && spec_free;
  wire pick_wb = spec_wb_valid && !spec_rd_valid && spec_free;

  aeg_rqt_pick #(
      .N(N),
      .W(ID_W)
  ) u_req_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(req_ready_q),
      .advance(pick_cand),
      .any(req_any),
      .idx(req_pick),
      .onehot(req_pick_oh)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] req_sel = select(trk_rec, req_pick_oh);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_op_q <= {OP_W{1'b0}};
      req_id_q <= {ID_W{1'b0}};
      starve_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= pick_cand || pick_rd || pick_wb;
      if (pick_cand) begin
        req_id_q <= req_pick;
        req_op_q <= op_record(
            lookup_type(
                req_sel[REC_KIND+:2], req_sel[REC_OWN]
            ),
            req_sel[REC_ADDR+:LINE_W],
            req_pick,
            socket_id,
            NO_SOCKS,
            NO_SOCKS,
            NO_SOCKS
        );
      end else if (pick_rd) begin
        req_id_q <= spec_rd_id;
        req_op_q <= op_record(
            spec_rd_own ? AEG_OP_RD_OWN : AEG_OP_RD_SHARED,
            spec_rd_addr,
            spec_rd_id,
            socket_id,
            NO_SOCKS,
            NO_SOCKS,
            NO_SOCKS
        );
      end else if (pick_wb) begin
        req_id_q <= spec_wb_id;
        req_op_q <= op_record(
            spec_wb_dirty ? AEG_OP_WB_DIRTY : AEG_OP_EVICT_CLEAN,
            spec_wb_addr,
            spec_wb_id,
            socket_id,
            NO_SOCKS,
            NO_SOCKS,
            NO_SOCKS
        );
      end
      starve_q <= req_any && !pick_cand;
    end
  end

  assign req_valid = req_valid_q;
  assign req_op = req_op_q;
  assign req_load = pick_cand ? req_pick_oh : {N{1'b0}};
  assign req_offer = req_free ? req_pick_oh : {N{1'b0}};
  assign req_offer_go = pick_go;
  assign spec_offer = spec_free;
  assign req_fire = req_take;
  assign req_fire_id = req_id_q;

  // re-entries
  reg rpl_valid_q;
  reg [OP_W-1:0] rpl_op_q;
  reg [ID_W-1:0] rpl_id_q;

  wire rpl_take = rpl_valid_q && rpl_ready;
  wire rpl_free = !rpl_valid_q || rpl_take;
  wire rpl_any;
  wire [ID_W-1:0] rpl_pick;
  wire [N-1:0] rpl_pick_oh;

  aeg_rqt_pick #(
      .N(N),
      .W(ID_W)
  ) u_rpl_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rpl_ready_q),
      .advance(rpl_free),
      .any(rpl_any),
      .idx(rpl_pick),
      .onehot(rpl_pick_oh)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] rpl_sel = select(trk_rec, rpl_pick_oh);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpl_valid_q <= 1'b0;
      rpl_op_q <= {OP_W{1'b0}};
      rpl_id_q <= {ID_W{1'b0}};
    end else if (rpl_free) begin
      rpl_valid_q <= rpl_any;
      if (rpl_any) begin
        rpl_id_q <= rpl_pick;
        rpl_op_q <= op_record(
            rpl_sel[REC_OWN] ? AEG_OP_RD_OWN : AEG_OP_RD_SHARED,
            rpl_sel[REC_ADDR+:LINE_W],
            rpl_pick,
            socket_id,
            NO_SOCKS,
            NO_SOCKS,
            NO_SOCKS
        );
      end
    end
  end

  assign rpl_valid = rpl_valid_q;
  assign rpl_op = rpl_op_q;
  assign rpl_load = (rpl_free && rpl_any) ? rpl_pick_oh : {N{1'b0}};
  assign rpl_fire = rpl_take;
  assign rpl_fire_id = rpl_id_q;

  // probe merges, a correction sets the late sockets present
  reg mrg_valid_q;
  reg [OP_W-1:0] mrg_op_q;

  wire mrg_free = !mrg_valid_q || mrg_ready;
  wire mrg_any;
  wire [ID_W-1:0] mrg_pick;
  wire [N-1:0] mrg_pick_oh;

  aeg_rqt_pick #(
      .N(N),
      .W(ID_W)
  ) u_mrg_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(mrg_ready_q),
      .advance(mrg_free),
      .any(mrg_any),
      .idx(mrg_pick),
      .onehot(mrg_pick_oh)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] mrg_sel = select(trk_rec, mrg_pick_oh);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SOCKS-1:0] pick_sset = mrg_sel[REC_SSET+:SOCKS];
  wire pick_fix = mrg_sel[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_q <= 1'b0;
      mrg_op_q <= {OP_W{1'b0}};
    end else if (mrg_free) begin
      mrg_valid_q <= mrg_any;
      if (mrg_any) begin
        mrg_op_q <= op_record(
            AEG_OP_MERGE,
            mrg_sel[REC_ADDR+:LINE_W],
            mrg_pick,
            socket_id,
            pick_sset,
            pick_fix ? pick_sset : mrg_sel[REC_MPRES+:SOCKS],
            pick_fix ? NO_SOCKS : mrg_sel[REC_OBS+:SOCKS]
        );
      end
    end
  end

  assign mrg_valid = mrg_valid_q;
  assign mrg_op = mrg_op_q;
  assign mrg_load = (mrg_free && mrg_any) ? mrg_pick_oh : {N{1'b0}};

endmodule
