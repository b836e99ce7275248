module aeg_rqt_cam #(
    parameter N = 96,
    parameter LINE_W = 42,
    parameter REGION_LSB = 6,
    parameter BANKSET_W = 10,
    parameter WAYS = 8,
    parameter WAY_W = 3
) (
    input wire [N*LINE_W-1:0] trk_addr,
    input wire [N-1:0] trk_vld,
    input wire [N-1:0] trk_looked,
    input wire [N-1:0] trk_filled,
    input wire [N-1:0] trk_learn,
    input wire [N*WAY_W-1:0] trk_way,

    // line searches of new trackers
    input wire [LINE_W-1:0] fresh_rd_addr,
    input wire [LINE_W-1:0] fresh_wb_addr,
    input wire [LINE_W-1:0] fresh_bv_addr,
    output wire [N-1:0] cam_rd,
    output wire [N-1:0] cam_wb,
    output wire [N-1:0] cam_bv,

    // p2 searches
    input wire qry_valid,
    input wire [LINE_W-1:0] qry_addr,
    output wire [WAYS-1:0] pin_mask,
    output wire [WAYS-1:0] learn_mask,
    output wire line_busy,
    output wire region_busy,

    // result region, wake set, writeback line
    input wire [LINE_W-REGION_LSB-1:0] res_region_addr,
    output wire [N-1:0] res_region,
    input wire wake_valid,
    input wire [BANKSET_W-1:0] wake_bankset,
    output wire [N-1:0] wake_set_hit,
    input wire [LINE_W-1:0] wbq_addr,
    output wire [N-1:0] wbq_line
);

  wire [N-1:0] qry_region;
  wire [N-1:0] qry_line;
  wire [N-1:0] qry_set;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_trk
      wire [LINE_W-1:0] addr = trk_addr[i*LINE_W+:LINE_W];
      assign cam_rd[i] = (addr == fresh_rd_addr);
      assign cam_wb[i] = (addr == fresh_wb_addr);
      assign cam_bv[i] = (addr == fresh_bv_addr);
      assign res_region[i] = (addr[LINE_W-1:REGION_LSB] == res_region_addr);
      assign qry_region[i] = (addr[LINE_W-1:REGION_LSB] == qry_addr[LINE_W-1:REGION_LSB]);
      assign qry_line[i] = qry_region[i] && (addr[REGION_LSB-1:0] == qry_addr[REGION_LSB-1:0]);
      assign qry_set[i] = (addr[REGION_LSB+:BANKSET_W] == qry_addr[REGION_LSB+:BANKSET_W]);
      assign wake_set_hit[i] = wake_valid && (addr[REGION_LSB+:BANKSET_W] == wake_bankset);
      assign wbq_line[i] = (addr == wbq_addr);
    end
  endgenerate

  // pinned ways of the p2 set, and those whose tracker is learning the entry
  wire [N-1:0] pinned = trk_vld & trk_looked & qry_set;
  wire [N-1:0] learning = pinned & trk_learn;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_pin
      wire [N-1:0] on_way;
      for (i = 0; i < N; i = i + 1) begin : g_trk
        assign on_way[i] = (trk_way[i*WAY_W+:WAY_W] == w);
      end
      assign pin_mask[w] = qry_valid && |(pinned & on_way);
      assign learn_mask[w] = qry_valid && |(learning & on_way);
    end
  endgenerate

  // a read keeps its line's presence from a SnpInv only until the fill is accepted. a later
  // SnpInv follows the read's CompAck, and its llc snoop takes the installed line.
  assign line_busy   = qry_valid && |(trk_vld & trk_looked & ~trk_filled & qry_line);
  assign region_busy = qry_valid && |(trk_vld & qry_region);

endmodule
