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
  `include "aeg_onehot.vh"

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

  // candidates are registered, less the one taken in the same cycle and a held grant
  wire [N-1:0] req_taken;
  wire [N-1:0] rpl_taken;
  wire [N-1:0] mrg_taken;
  reg [N-1:0] req_ready_q;
  reg [N-1:0] rpl_ready_q;
  reg [N-1:0] mrg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= {N{1'b0}};
      rpl_ready_q <= {N{1'b0}};
      mrg_ready_q <= {N{1'b0}};
    end else begin
      req_ready_q <= req_cand & ~req_taken;
      rpl_ready_q <= rpl_cand & ~rpl_taken;
      mrg_ready_q <= mrg_cand & ~mrg_taken;
    end
  end

  // first lookups
  reg req_valid_q;
  reg [OP_W-1:0] req_op_q;
  reg [ID_W-1:0] req_id_q;
  reg starve_q;

  wire req_take = req_valid_q && req_ready;
  wire req_free = !req_valid_q || req_take;

  // candidate grants, a front register and a skid register. the front grant offers its
  // tracker and its record to the op register, and the pick waits only for an empty skid
  // register, so neither the filter's ready nor the acceptances reach the pick.
  reg cgrant_valid_q;
  reg [N-1:0] cgrant_q;
  reg cskid_valid_q;
  reg [N-1:0] cskid_q;

  wire [ID_W-1:0] cgrant_id = encode(cgrant_q);
  wire req_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // grant numbers are encoded from the grant registers
  wire [ID_W-1:0] req_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] req_pick_oh;
  wire req_pick_load = req_any && !cskid_valid_q;

  // a new read or writeback takes the register unless a starved grant holds it. the
  // front grant goes only by the late acceptances.
  wire pick_go = starve_q || (!spec_rd_valid && !spec_wb_valid);
  wire pick_cand = req_free && cgrant_valid_q && pick_go;
  wire spec_free = req_free && !(cgrant_valid_q && starve_q);
  wire pick_rd = spec_rd_valid && spec_free;
  wire pick_wb = spec_wb_valid && !spec_rd_valid && spec_free;
  wire cgrant_open = !cgrant_valid_q || pick_cand;

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_LATE(1)
  ) u_req_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(req_ready_q),
      .advance(req_pick_load),
      .any(req_any),
      .idx(req_pick),
      .onehot(req_pick_oh)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgrant_valid_q <= 1'b0;
      cgrant_q <= {N{1'b0}};
      cskid_valid_q <= 1'b0;
      cskid_q <= {N{1'b0}};
    end else begin
      if (cgrant_open) begin
        cgrant_valid_q <= cskid_valid_q || req_pick_load;
        if (cskid_valid_q) begin
          cgrant_q <= cskid_q;
        end else if (req_pick_load) begin
          cgrant_q <= req_pick_oh;
        end
      end

      if (cgrant_open) begin
        cskid_valid_q <= 1'b0;
      end else if (req_pick_load) begin
        cskid_valid_q <= 1'b1;
        cskid_q <= req_pick_oh;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] req_sel = select(trk_rec, cgrant_q);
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
        req_id_q <= cgrant_id;
        req_op_q <= op_record(
            lookup_type(
                req_sel[REC_KIND+:2], req_sel[REC_OWN]
            ),
            req_sel[REC_ADDR+:LINE_W],
            cgrant_id,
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
      starve_q <= cgrant_valid_q && !pick_cand;
    end
  end

  assign req_valid = req_valid_q;
  assign req_op = req_op_q;
  assign req_taken = (req_pick_load ? req_pick_oh : {N{1'b0}}) |
      (cgrant_valid_q ? cgrant_q : {N{1'b0}}) | (cskid_valid_q ? cskid_q : {N{1'b0}});
  assign req_offer = (req_free && cgrant_valid_q) ? cgrant_q : {N{1'b0}};
  assign req_offer_go = pick_go;
  assign spec_offer = spec_free;
  assign req_fire = req_take;
  assign req_fire_id = req_id_q;

  // re-entries and probe merges. each pick is registered as a grant, and the tracker's
  // record is selected in the next cycle, when the grant moves on and the tracker learns
  // of it, so no pick reaches the tracker state. the filter's ready comes late, so a grant
  // that finds the op register held moves into a skid register, and the pick waits only
  // for an empty skid register.

  // re-entries
  reg rgrant_valid_q;
  reg [N-1:0] rgrant_q;
  reg rskid_valid_q;
  reg [OP_W-1:0] rskid_op_q;
  reg [ID_W-1:0] rskid_id_q;
  reg rpl_valid_q;
  reg [OP_W-1:0] rpl_op_q;
  reg [ID_W-1:0] rpl_id_q;

  wire rpl_take = rpl_valid_q && rpl_ready;
  wire rpl_free = !rpl_valid_q || rpl_ready;
  wire rgrant_move = rgrant_valid_q && !rskid_valid_q;
  wire [ID_W-1:0] rgrant_id = encode(rgrant_q);
  wire rpl_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // grant numbers are encoded from the grant registers
  wire [ID_W-1:0] rpl_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] rpl_pick_oh;
  wire rpl_pick_load = rpl_any && !(rgrant_valid_q && rskid_valid_q);

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_LATE(1)
  ) u_rpl_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rpl_ready_q),
      .advance(rpl_pick_load),
      .any(rpl_any),
      .idx(rpl_pick),
      .onehot(rpl_pick_oh)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] rpl_sel = select(trk_rec, rgrant_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OP_W-1:0] rgrant_op = op_record(
      rpl_sel[REC_OWN] ? AEG_OP_RD_OWN : AEG_OP_RD_SHARED,
      rpl_sel[REC_ADDR+:LINE_W],
      rgrant_id,
      socket_id,
      NO_SOCKS,
      NO_SOCKS,
      NO_SOCKS
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgrant_valid_q <= 1'b0;
      rgrant_q <= {N{1'b0}};
    end else if (rpl_pick_load) begin
      rgrant_valid_q <= 1'b1;
      rgrant_q <= rpl_pick_oh;
    end else if (rgrant_move) begin
      rgrant_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rskid_valid_q <= 1'b0;
      rskid_op_q <= {OP_W{1'b0}};
      rskid_id_q <= {ID_W{1'b0}};
      rpl_valid_q <= 1'b0;
      rpl_op_q <= {OP_W{1'b0}};
      rpl_id_q <= {ID_W{1'b0}};
    end else begin
      if (rpl_free) begin
        rpl_valid_q <= rskid_valid_q || rgrant_move;
        if (rskid_valid_q) begin
          rpl_op_q <= rskid_op_q;
          rpl_id_q <= rskid_id_q;
        end else if (rgrant_move) begin
          rpl_op_q <= rgrant_op;
          rpl_id_q <= rgrant_id;
        end
      end

      if (rpl_free) begin
        rskid_valid_q <= 1'b0;
      end else if (rgrant_move) begin
        rskid_valid_q <= 1'b1;
        rskid_op_q <= rgrant_op;
        rskid_id_q <= rgrant_id;
      end
    end
  end

  assign rpl_valid = rpl_valid_q;
  assign rpl_op = rpl_op_q;
  assign rpl_load = rgrant_move ? rgrant_q : {N{1'b0}};
  assign rpl_taken = (rpl_pick_load ? rpl_pick_oh : {N{1'b0}}) | (rgrant_valid_q ? rgrant_q : {N{1'b0}});
  assign rpl_fire = rpl_take;
  assign rpl_fire_id = rpl_id_q;

  // probe merges, a correction sets the late sockets present
  reg mgrant_valid_q;
  reg [N-1:0] mgrant_q;
  reg mskid_valid_q;
  reg [OP_W-1:0] mskid_op_q;
  reg mrg_valid_q;
  reg [OP_W-1:0] mrg_op_q;

  wire mrg_free = !mrg_valid_q || mrg_ready;
  wire mgrant_move = mgrant_valid_q && !mskid_valid_q;
  wire [ID_W-1:0] mgrant_id = encode(mgrant_q);
  wire mrg_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // grant numbers are encoded from the grant registers
  wire [ID_W-1:0] mrg_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] mrg_pick_oh;
  wire mrg_pick_load = mrg_any && !(mgrant_valid_q && mskid_valid_q);

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_LATE(1)
  ) u_mrg_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(mrg_ready_q),
      .advance(mrg_pick_load),
      .any(mrg_any),
      .idx(mrg_pick),
      .onehot(mrg_pick_oh)
  );

  // the record is taken in the cycle that the tracker starts to collect late snoops
  /* verilator lint_off UNUSEDSIGNAL */
  // each pick uses a few fields of the record
  wire [REC_W-1:0] mrg_sel = select(trk_rec, mgrant_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SOCKS-1:0] grant_sset = mrg_sel[REC_SSET+:SOCKS];
  wire grant_fix = mrg_sel[0];
  wire [OP_W-1:0] mgrant_op = op_record(
      AEG_OP_MERGE,
      mrg_sel[REC_ADDR+:LINE_W],
      mgrant_id,
      socket_id,
      grant_sset,
      grant_fix ? grant_sset : mrg_sel[REC_MPRES+:SOCKS],
      grant_fix ? NO_SOCKS : mrg_sel[REC_OBS+:SOCKS]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgrant_valid_q <= 1'b0;
      mgrant_q <= {N{1'b0}};
    end else if (mrg_pick_load) begin
      mgrant_valid_q <= 1'b1;
      mgrant_q <= mrg_pick_oh;
    end else if (mgrant_move) begin
      mgrant_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mskid_valid_q <= 1'b0;
      mskid_op_q <= {OP_W{1'b0}};
      mrg_valid_q <= 1'b0;
      mrg_op_q <= {OP_W{1'b0}};
    end else begin
      if (mrg_free) begin
        mrg_valid_q <= mskid_valid_q || mgrant_move;
        if (mskid_valid_q) begin
          mrg_op_q <= mskid_op_q;
        end else if (mgrant_move) begin
          mrg_op_q <= mgrant_op;
        end
      end

      if (mrg_free) begin
        mskid_valid_q <= 1'b0;
      end else if (mgrant_move) begin
        mskid_valid_q <= 1'b1;
        mskid_op_q <= mgrant_op;
      end
    end
  end

  assign mrg_valid = mrg_valid_q;
  assign mrg_op = mrg_op_q;
  assign mrg_load = mgrant_move ? mgrant_q : {N{1'b0}};
  assign mrg_taken = (mrg_pick_load ? mrg_pick_oh : {N{1'b0}}) | (mgrant_valid_q ? mgrant_q : {N{1'b0}});

endmodule
