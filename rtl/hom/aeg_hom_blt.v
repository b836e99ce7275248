module aeg_hom_blt (
    input wire clk,
    input wire rst_n,

    // read arrival
    input wire rd_alloc,
    input wire [41:0] rd_addr,
    output wire blt_avail,
    output reg [5:0] blt_new,

    // writeback arrival
    input wire wb_alloc,
    input wire [3:0] wb_idx,
    input wire [41:0] wb_addr,

    // search results of last cycle's arrivals
    output wire [79:0] stg_rd_hit,
    output wire [79:0] stg_wb_hit,
    output wire stg_wb_same,

    // last cycle's writeback arrival
    output reg wb_new_valid_q,
    output reg [3:0] wb_new_idx_q,
    output reg [41:0] wb_new_addr_q,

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
  localparam N = BLT_N;
  localparam WB_N = AEG_HOM_WB_N;
  localparam HLD_N = BLT_N + WB_N;
  localparam LINE_W = AEG_LINE_W;

  reg [LINE_W-1:0] blt_addr_q[0:BLT_N-1];
  reg [LINE_W-1:0] wb_addr_q[0:WB_N-1];
  reg [HLD_N-1:0] tail_q;
  reg [BLT_N-1:0] blt_wpend_q;

  // the line of a new entry is written one cycle late, so the arriving
  // address drives no compare and only loads registers
  reg new_valid_q;
  reg [AEG_HOM_W-1:0] new_idx_q;
  reg [LINE_W-1:0] new_addr_q;

  wire [BLT_N-1:0] blt_release = blt_valid_q & blt_ack_q & ~blt_wpend_q;
  assign hld_release = {wb_release, blt_release};

  wire [HLD_N-1:0] hld_valid = {wb_live, blt_valid_q};

  // tail search
  // an arrival is searched for in the cycle after it is taken, from its
  // registered line, because the local request reaches the home too late for
  // a compare against every entry. the tail it hits is cleared only then.
  // the search reads the entries and tails written at the end of the arrival
  // cycle, which hold the arrivals of the cycle before, and masks only the
  // entry and tracker staged now. those belong to the requests taken with
  // the searched one, which the line compare below covers.
  reg [HLD_N-1:0] fresh;

  always @* begin
    fresh = {HLD_N{1'b0}};
    if (new_valid_q) begin
      fresh[{1'b0, new_idx_q}] = 1'b1;
    end
    if (wb_new_valid_q) begin
      fresh[{3'b100, wb_new_idx_q}] = 1'b1;
    end
  end

  wire [HLD_N-1:0] hit_open = hld_valid & tail_q & ~fresh;
  wire [HLD_N-1:0] rd_line_hit;
  wire [HLD_N-1:0] wb_line_hit;

  genvar g;
  generate
    for (g = 0; g < BLT_N; g = g + 1) begin : g_blt_search
      assign rd_line_hit[g] = blt_addr_q[g] == new_addr_q;
      assign wb_line_hit[g] = blt_addr_q[g] == wb_new_addr_q;
    end
    for (g = 0; g < WB_N; g = g + 1) begin : g_wb_search
      assign rd_line_hit[BLT_N+g] = wb_addr_q[g] == new_addr_q;
      assign wb_line_hit[BLT_N+g] = wb_addr_q[g] == wb_new_addr_q;
    end
  endgenerate

  assign stg_rd_hit = rd_line_hit & hit_open & {HLD_N{new_valid_q}};
  assign stg_wb_hit = wb_line_hit & hit_open & {HLD_N{wb_new_valid_q}};

  // free entry, the lowest one
  // a read takes its entry one cycle after arrival, from the registered
  // arrival, so the late local request drives no entry state. the entry
  // taken in that cycle counts as used for the next arrival, from a
  // registered one-hot, so no decode sits in front of the pick.
  `include "aeg_prefix.vh"

  reg [BLT_N-1:0] new_hot_q;
  wire [BLT_N-1:0] blt_free = ~blt_valid_q & ~(new_hot_q & {BLT_N{new_valid_q}});
  wire [BLT_N-1:0] blt_new_hot = blt_free & ~below(blt_free);
  integer h;

  always @* begin
    blt_new = {AEG_HOM_W{1'b0}};
    for (h = 0; h < BLT_N; h = h + 1) begin
      if (blt_new_hot[h]) begin
        blt_new = blt_new | h[AEG_HOM_W-1:0];
      end
    end
  end

  assign blt_avail = |blt_free;

  // a writeback taken with a read of its line queues behind the read
  assign stg_wb_same = new_valid_q & wb_new_valid_q & (new_addr_q == wb_new_addr_q);

  // the newest arrival of a line becomes its tail, and a read does not when
  // a writeback of its line came with it
  reg [HLD_N-1:0] tail_next;

  always @* begin
    tail_next = tail_q & ~hld_release & ~stg_rd_hit & ~stg_wb_hit;
    if (new_valid_q) begin
      tail_next[{1'b0, new_idx_q}] = !stg_wb_same;
    end
    if (wb_new_valid_q) begin
      tail_next[{3'b100, wb_new_idx_q}] = 1'b1;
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
      new_hot_q <= {BLT_N{1'b0}};
      wb_new_valid_q <= 1'b0;
      wb_new_idx_q <= 4'd0;
    end else begin
      tail_q <= tail_next;
      new_valid_q <= rd_alloc;
      new_idx_q <= blt_new;
      new_hot_q <= blt_new_hot;
      wb_new_valid_q <= wb_alloc;
      wb_new_idx_q <= wb_idx;
      blt_valid_q <= blt_valid_q & ~blt_release;
      blt_done_q  <= blt_done_q & ~blt_release;
      blt_ack_q   <= blt_ack_q & ~blt_release;
      if (new_valid_q) begin
        blt_valid_q[new_idx_q] <= 1'b1;
        blt_done_q[new_idx_q]  <= 1'b0;
        blt_ack_q[new_idx_q]   <= 1'b0;
        blt_wpend_q[new_idx_q] <= 1'b0;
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
    new_addr_q <= rd_addr;
    if (new_valid_q) begin
      blt_addr_q[new_idx_q] <= new_addr_q;
    end
    wb_new_addr_q <= wb_addr;
    if (wb_new_valid_q) begin
      wb_addr_q[wb_new_idx_q] <= wb_new_addr_q;
    end
  end

endmodule
