module aeg_hom_blt (
    input wire clk,
    input wire rst_n,

    // read arrival
    input wire rd_alloc,
    input wire [41:0] rd_addr,
    output wire blt_avail,
    output reg [5:0] blt_new,
    output reg [79:0] rd_hit,

    // writeback arrival
    input wire wb_alloc,
    input wire [3:0] wb_idx,
    input wire [41:0] wb_addr,
    output reg [79:0] wb_hit,
    output wire wb_same,

    // writeback trackers
    input wire [15:0] wb_live,
    input wire [15:0] wb_release,

    // entry events
    input wire done_valid,
    input wire [5:0] done_idx,
    input wire ack_valid,
    input wire [5:0] ack_idx,
    input wire wset_valid,
    input wire [5:0] wset_idx,
    input wire wclr_valid,
    input wire [5:0] wclr_idx,

    // line released
    output wire [79:0] hld_release,

    // state
    output reg [63:0] blt_valid_q,
    output reg [63:0] blt_done_q,
    output reg [63:0] blt_ack_q
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLT_N = AEG_BLT_N;
  localparam WB_N = AEG_HOM_WB_N;
  localparam HLD_N = BLT_N + WB_N;
  localparam LINE_W = AEG_LINE_W;

  reg [LINE_W-1:0] blt_addr_q[0:BLT_N-1];
  reg [LINE_W-1:0] wb_addr_q[0:WB_N-1];
  reg [HLD_N-1:0] tail_q;
  reg [BLT_N-1:0] blt_wpend_q;

  // the line of a new entry is written one cycle late, so the arriving
  // address drives only the search, and is compared from here meanwhile
  reg new_valid_q;
  reg [AEG_HOM_W-1:0] new_idx_q;
  reg [LINE_W-1:0] new_addr_q;

  wire [BLT_N-1:0] blt_release = blt_valid_q & blt_ack_q & ~blt_wpend_q;
  assign hld_release = {wb_release, blt_release};

  wire [HLD_N-1:0] hld_valid = {wb_live, blt_valid_q};

  // tail search
  integer h;

  wire rd_new_hit = new_addr_q == rd_addr;
  wire wb_new_hit = new_addr_q == wb_addr;

  always @* begin
    rd_hit = {HLD_N{1'b0}};
    wb_hit = {HLD_N{1'b0}};
    for (h = 0; h < BLT_N; h = h + 1) begin
      if (new_valid_q && new_idx_q == h[AEG_HOM_W-1:0]) begin
        rd_hit[h] = rd_new_hit;
        wb_hit[h] = wb_new_hit;
      end else begin
        rd_hit[h] = blt_addr_q[h] == rd_addr;
        wb_hit[h] = blt_addr_q[h] == wb_addr;
      end
    end
    for (h = 0; h < WB_N; h = h + 1) begin
      rd_hit[BLT_N+h] = wb_addr_q[h] == rd_addr;
      wb_hit[BLT_N+h] = wb_addr_q[h] == wb_addr;
    end
    rd_hit = rd_hit & hld_valid & tail_q & ~hld_release;
    wb_hit = wb_hit & hld_valid & tail_q & ~hld_release;
  end

  // free entry
  always @* begin
    blt_new = {AEG_HOM_W{1'b0}};
    for (h = BLT_N - 1; h >= 0; h = h - 1) begin
      if (!blt_valid_q[h]) begin
        blt_new = h[AEG_HOM_W-1:0];
      end
    end
  end

  assign blt_avail = ~&blt_valid_q;

  // a writeback arriving with a read of its line queues behind the read
  assign wb_same   = rd_alloc & wb_alloc & (rd_addr == wb_addr);

  // the newest arrival of a line becomes its tail
  reg [HLD_N-1:0] tail_next;

  always @* begin
    tail_next = tail_q & ~hld_release;
    if (rd_alloc) begin
      tail_next = tail_next & ~rd_hit;
      tail_next[{1'b0, blt_new}] = ~wb_same;
    end
    if (wb_alloc) begin
      tail_next = tail_next & ~wb_hit;
      tail_next[{3'b100, wb_idx}] = 1'b1;
    end
  end

  // entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blt_valid_q <= {BLT_N{1'b0}};
      blt_done_q <= {BLT_N{1'b0}};
      blt_ack_q <= {BLT_N{1'b0}};
      blt_wpend_q <= {BLT_N{1'b0}};
      tail_q <= {HLD_N{1'b0}};
      new_valid_q <= 1'b0;
      new_idx_q <= {AEG_HOM_W{1'b0}};
    end else begin
      tail_q <= tail_next;
      new_valid_q <= rd_alloc;
      if (rd_alloc) begin
        new_idx_q <= blt_new;
      end
      blt_valid_q <= blt_valid_q & ~blt_release;
      blt_done_q  <= blt_done_q & ~blt_release;
      blt_ack_q   <= blt_ack_q & ~blt_release;
      if (rd_alloc) begin
        blt_valid_q[blt_new] <= 1'b1;
        blt_done_q[blt_new]  <= 1'b0;
        blt_ack_q[blt_new]   <= 1'b0;
        blt_wpend_q[blt_new] <= 1'b0;
      end
      if (done_valid) begin
        blt_done_q[done_idx] <= 1'b1;
      end
      if (ack_valid) begin
        blt_ack_q[ack_idx] <= 1'b1;
      end
      if (wset_valid) begin
        blt_wpend_q[wset_idx] <= 1'b1;
      end
      if (wclr_valid) begin
        blt_wpend_q[wclr_idx] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_alloc) begin
      new_addr_q <= rd_addr;
    end
    if (new_valid_q) begin
      blt_addr_q[new_idx_q] <= new_addr_q;
    end
    if (wb_alloc) begin
      wb_addr_q[wb_idx] <= wb_addr;
    end
  end

endmodule
