module aeg_hom_ser (
    input wire clk,
    input wire rst_n,

    // read trackers free to take their line, tracker t in each field's slice t
    input wire [47:0] ser_req,
    input wire [48*42-1:0] rd_addr_flat,
    input wire [47:0] rd_own,
    input wire [48*2-1:0] rd_soc_flat,
    input wire [48*7-1:0] rd_rid_flat,
    input wire [48*4-1:0] rd_sset_flat,

    // read taken this cycle
    input wire rd_take,
    input wire [5:0] rd_new,
    input wire rd_idle_any,
    input wire [41:0] rd_addr,
    input wire rd_msg_own,
    input wire [1:0] rd_soc,
    input wire [6:0] rd_rid,
    input wire [3:0] rd_sset,
    input wire [5:0] rd_blt,
    input wire [79:0] stg_hit,
    input wire [79:0] hld_release,
    input wire mem_byp_room,

    // line owner chosen
    output wire ser_any,
    output wire [47:0] ser_hot,
    output wire rd_byp,

    // request for the serialized request register
    output wire ser_load,
    output wire [41:0] ser_next_addr,
    output wire ser_next_own,
    output wire [1:0] ser_next_soc,
    output wire [6:0] ser_next_rid,
    output wire [3:0] ser_next_sset,
    output wire [5:0] ser_next_trk,

    // arrival stage
    output reg stg_valid_q,
    output reg stg_byp_q,
    output reg [5:0] stg_trk_q,
    output reg [41:0] stg_addr_q,
    output reg stg_own_q,
    output reg [6:0] stg_rid_q,
    output reg [1:0] stg_soc_q,
    output reg [3:0] stg_sset_q,
    output reg [5:0] stg_blt_q,
    output wire stg_byp,
    output wire stg_byp_cancel,

    // search result stage
    output reg res_valid_q,
    output reg [5:0] res_trk_q,
    output reg [6:0] res_pred_q,
    output reg [3:0] res_sset_q,
    output wire res_own,
    output wire res_disc,
    output wire res_wait
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam TRK_W = AEG_HOM_W;
  localparam HLD_W = 7;
  localparam HLD_N = AEG_BLT_N + AEG_HOM_WB_N;
  localparam SRC_N = AEG_SOCKS;
  localparam SRC_W = AEG_SOCK_W;
  localparam LINE_W = AEG_LINE_W;
  localparam RID_W = AEG_RQT_W;

  // unpacked views
  wire [LINE_W-1:0] rd_addr_of[0:RD_N-1];
  wire [ SRC_W-1:0] rd_soc_of [0:RD_N-1];
  wire [ RID_W-1:0] rd_rid_of [0:RD_N-1];
  wire [ SRC_N-1:0] rd_sset_of[0:RD_N-1];

  genvar g;
  generate
    for (g = 0; g < RD_N; g = g + 1) begin : g_rd
      assign rd_addr_of[g] = rd_addr_flat[g*LINE_W+:LINE_W];
      assign rd_soc_of[g]  = rd_soc_flat[g*SRC_W+:SRC_W];
      assign rd_rid_of[g]  = rd_rid_flat[g*RID_W+:RID_W];
      assign rd_sset_of[g] = rd_sset_flat[g*SRC_N+:SRC_N];
    end
  endgenerate

  // serialization
  // the one-hot grant steers the tracker fields without a decode, and the
  // index only feeds an observation point
  wire [TRK_W-1:0] ser_idx;

  aeg_rr_pick #(
      .N(RD_N),
      .W(TRK_W)
  ) u_ser_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ser_req),
      .advance(1'b1),
      .any(ser_any),
      .idx(ser_idx),
      .onehot(ser_hot)
  );

  // a read that finds an idle memory port is sent to memory on arrival,
  // before the table search of the next cycle is known, because the local
  // request and its line reach the home late in the cycle. when the search
  // finds the line held, the read loses its ownership and its memory data is
  // discarded, and the tracker reads again once it owns the line.
  assign rd_byp = rd_take & rd_idle_any & mem_byp_room & ~ser_any;

  reg [LINE_W-1:0] ser_addr;
  reg ser_own;
  reg [SRC_W-1:0] ser_soc;
  reg [RID_W-1:0] ser_rid;
  reg [SRC_N-1:0] ser_sset;
  integer t;

  always @* begin
    ser_addr = {LINE_W{1'b0}};
    ser_own  = 1'b0;
    ser_soc  = {SRC_W{1'b0}};
    ser_rid  = {RID_W{1'b0}};
    ser_sset = {SRC_N{1'b0}};
    for (t = 0; t < RD_N; t = t + 1) begin
      ser_addr = ser_addr | (rd_addr_of[t] & {LINE_W{ser_hot[t]}});
      ser_own  = ser_own | (rd_own[t] & ser_hot[t]);
      ser_soc  = ser_soc | (rd_soc_of[t] & {SRC_W{ser_hot[t]}});
      ser_rid  = ser_rid | (rd_rid_of[t] & {RID_W{ser_hot[t]}});
      ser_sset = ser_sset | (rd_sset_of[t] & {SRC_N{ser_hot[t]}});
    end
  end

  // a serialized tracker goes ahead of an arriving read
  assign ser_load = ser_any | rd_take;
  assign ser_next_addr = ser_any ? ser_addr : rd_addr;
  assign ser_next_own  = ser_any ? ser_own : rd_msg_own;
  assign ser_next_soc  = ser_any ? ser_soc : rd_soc;
  assign ser_next_rid  = ser_any ? ser_rid : rd_rid;
  assign ser_next_sset = ser_any ? ser_sset : rd_sset;
  assign ser_next_trk  = ser_any ? ser_idx : rd_new;

  // arrival stage
  // the arriving read loads only this stage, and its tracker takes the line
  // and the other fields from here one cycle later, before anything reads them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_valid_q <= 1'b0;
      stg_byp_q   <= 1'b0;
      stg_trk_q   <= {TRK_W{1'b0}};
      stg_sset_q  <= {SRC_N{1'b0}};
      stg_addr_q  <= {LINE_W{1'b0}};
    end else begin
      stg_valid_q <= rd_take;
      stg_byp_q   <= rd_byp;
      if (rd_take) begin
        stg_trk_q  <= rd_new;
        stg_sset_q <= rd_sset;
        stg_addr_q <= rd_addr;
      end
    end
  end

  // the other fields of the staged read, written into its tracker from here
  always @(posedge clk) begin
    if (rd_take) begin
      stg_own_q <= rd_msg_own;
      stg_rid_q <= rd_rid;
      stg_soc_q <= rd_soc;
      stg_blt_q <= rd_blt;
    end
  end

  // bypass that found its line held, its memory data is discarded
  wire stg_hit_any = |stg_hit;

  assign stg_byp_cancel = stg_byp_q & stg_hit_any;
  assign stg_byp = stg_byp_q & ~stg_hit_any;

  // predecessor of the staged read
  integer h;
  reg [HLD_W-1:0] stg_pred;
  wire stg_wait = stg_valid_q & (|(stg_hit & ~hld_release));

  always @* begin
    stg_pred = {HLD_W{1'b0}};
    for (h = 0; h < HLD_N; h = h + 1) begin
      if (stg_hit[h]) begin
        stg_pred = stg_pred | h[HLD_W-1:0];
      end
    end
  end

  // search result stage
  // the search result is registered before it steers the 48 trackers, so a
  // read that owns its line on arrival takes it one cycle later, and one
  // whose line is held marks its early memory read discarded then. the
  // tracker keeps its arrival wait until this stage has written it, and a
  // release in this cycle is taken here.
  reg res_byp_q;
  reg res_held_q;
  reg res_wait_q;
  wire [(1<<HLD_W)-1:0] hld_release_all = {{((1 << HLD_W) - HLD_N) {1'b0}}, hld_release};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_byp_q   <= 1'b0;
      res_held_q  <= 1'b0;
      res_wait_q  <= 1'b0;
      res_trk_q   <= {TRK_W{1'b0}};
      res_pred_q  <= {HLD_W{1'b0}};
      res_sset_q  <= {SRC_N{1'b0}};
    end else begin
      res_valid_q <= stg_valid_q;
      res_byp_q   <= stg_byp_q;
      res_held_q  <= stg_hit_any;
      res_wait_q  <= stg_wait;
      if (stg_valid_q) begin
        res_trk_q  <= stg_trk_q;
        res_pred_q <= stg_pred;
        res_sset_q <= stg_sset_q;
      end
    end
  end

  assign res_own  = res_byp_q & ~res_held_q;
  assign res_disc = res_byp_q & res_held_q;
  assign res_wait = res_wait_q & ~hld_release_all[res_pred_q];

endmodule
