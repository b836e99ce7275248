module aeg_rfa_wbuf (
    input wire clk,
    input wire rst_n,

    // initialization walk
    input wire init_valid,
    input wire [7:0] init_set,

    // p0 read of this bank
    input wire read_valid,
    input wire [7:0] read_set,

    // p3 row write
    input wire push_valid,
    input wire [7:0] push_set,
    input wire [767:0] push_row,

    // p1 forwarding
    input wire [7:0] fwd_set,
    output wire fwd_hit,
    output reg [767:0] fwd_row,

    // sets of the ops in p1 to p3 held by an entry, apart from the drain candidate
    input wire [7:0] stay_set_p2,
    input wire [7:0] stay_set_p3,
    output wire stay_p1,
    output wire stay_p2,
    output wire stay_p3,
    output wire leave_p1,
    output wire leave_p2,
    output wire leave_p3,
    output wire drain_fire,
    output wire push_held,

    output wire [2:0] count,

    // macro port
    output wire ram_enable,
    output wire ram_write,
    output wire [7:0] ram_addr,
    output wire [767:0] ram_wdata
);

  `include "aeg_defs.vh"

  localparam ENTRIES = 4;
  localparam CNT_W = 3;

  reg [ENTRIES-1:0] valid_q;
  reg [AEG_SET_W-1:0] set_q[0:ENTRIES-1];
  reg [AEG_ROW_W-1:0] row_q[0:ENTRIES-1];
  integer e;

  // drain the lowest valid entry while the bank is not read
  wire [ENTRIES-1:0] drain_pick = valid_q & (~valid_q + {{(ENTRIES - 1) {1'b0}}, 1'b1});
  wire drain_valid = !init_valid && !read_valid && (|valid_q);
  reg [AEG_SET_W-1:0] drain_set;
  reg [AEG_ROW_W-1:0] drain_row;

  always @(*) begin
    drain_set = {AEG_SET_W{1'b0}};
    drain_row = {AEG_ROW_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (drain_pick[e]) begin
        drain_set = drain_set | set_q[e];
        drain_row = drain_row | row_q[e];
      end
    end
  end

  // a write to a set already held replaces that entry, so a set has one entry
  reg  [ENTRIES-1:0] push_match;
  wire [ENTRIES-1:0] free_mask = ~valid_q;
  wire [ENTRIES-1:0] free_pick = free_mask & (~free_mask + {{(ENTRIES - 1) {1'b0}}, 1'b1});
  wire [ENTRIES-1:0] push_slot = (|push_match) ? push_match : free_pick;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      push_match[e] = valid_q[e] && (set_q[e] == push_set);
    end
  end

  reg [ENTRIES-1:0] valid_next;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      valid_next[e] = (push_valid && push_slot[e]) || (valid_q[e] && !(drain_valid && drain_pick[e]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
    end else begin
      valid_q <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (push_valid && push_slot[e]) begin
        set_q[e] <= push_set;
        row_q[e] <= push_row;
      end
    end
  end

  // forwarding to the p1 read
  reg [ENTRIES-1:0] fwd_match;

  always @(*) begin
    fwd_row = {AEG_ROW_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      fwd_match[e] = valid_q[e] && (set_q[e] == fwd_set);
      if (fwd_match[e]) begin
        fwd_row = fwd_row | row_q[e];
      end
    end
  end

  assign fwd_hit = |fwd_match;

  // the drain candidate leaves at the end of the cycle when drain_fire is high
  reg [ENTRIES-1:0] stay_match_p2;
  reg [ENTRIES-1:0] stay_match_p3;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      stay_match_p2[e] = valid_q[e] && (set_q[e] == stay_set_p2);
      stay_match_p3[e] = valid_q[e] && (set_q[e] == stay_set_p3);
    end
  end

  assign stay_p1 = |(fwd_match & ~drain_pick);
  assign stay_p2 = |(stay_match_p2 & ~drain_pick);
  assign stay_p3 = |(stay_match_p3 & ~drain_pick);
  assign leave_p1 = |(fwd_match & drain_pick);
  assign leave_p2 = |(stay_match_p2 & drain_pick);
  assign leave_p3 = |(stay_match_p3 & drain_pick);
  assign drain_fire = drain_valid;
  assign push_held = |push_match;

  reg [CNT_W-1:0] count_sum;

  always @(*) begin
    count_sum = {CNT_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      count_sum = count_sum + {{(CNT_W - 1) {1'b0}}, valid_q[e]};
    end
  end

  assign count = count_sum;

  // macro port
  assign ram_enable = init_valid || read_valid || drain_valid;
  assign ram_write = init_valid || !read_valid;
  assign ram_addr = init_valid ? init_set : (read_valid ? read_set : drain_set);
  assign ram_wdata = init_valid ? {AEG_ROW_W{1'b0}} : drain_row;

endmodule
