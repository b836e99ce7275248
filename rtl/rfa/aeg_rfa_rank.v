module aeg_rfa_rank (
    // p1 presence sums of four-line groups
    input  wire [767:0] sum_row,
    output reg  [383:0] sum,

    // p2 ranking of the row or of the last row written
    input  wire [767:0] row,
    input  wire [383:0] row_sum,
    input  wire [767:0] last_row,
    input  wire [ 55:0] last_count,
    input  wire         last_sel,
    output reg  [  7:0] way_valid,
    output reg  [  7:0] way_pres,
    output reg  [ 55:0] way_count,
    output reg  [ 63:0] way_ahead
);

  `include "aeg_defs.vh"

  localparam CNT_W = AEG_LIDX_W + 1;
  localparam KEY_W = CNT_W + 1;
  localparam PTR_W = AEG_WAY_W;
  localparam GROUPS = AEG_LINES / 4;
  localparam SUM_W = 3;
  localparam WAY_SUM_W = GROUPS * SUM_W;

  // presence count as a balanced adder tree, its first two levels in p1
  function [WAY_SUM_W-1:0] group_sums;
    input [AEG_LINES-1:0] bits;
    reg [1:0] pair_low;
    reg [1:0] pair_high;
    integer i;
    begin
      for (i = 0; i < GROUPS; i = i + 1) begin
        pair_low = {1'b0, bits[4*i]} + {1'b0, bits[4*i+1]};
        pair_high = {1'b0, bits[4*i+2]} + {1'b0, bits[4*i+3]};
        group_sums[SUM_W*i+:SUM_W] = {1'b0, pair_low} + {1'b0, pair_high};
      end
    end
  endfunction

  function [CNT_W-1:0] sums_count;
    input [WAY_SUM_W-1:0] sums;
    reg [31:0] sum8;
    reg [19:0] sum16;
    reg [11:0] sum32;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        sum8[4*i+:4] = {1'b0, sums[6*i+:3]} + {1'b0, sums[6*i+3+:3]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        sum16[5*i+:5] = {1'b0, sum8[8*i+:4]} + {1'b0, sum8[8*i+4+:4]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        sum32[6*i+:6] = {1'b0, sum16[10*i+:5]} + {1'b0, sum16[10*i+5+:5]};
      end
      sums_count = {1'b0, sum32[5:0]} + {1'b0, sum32[11:6]};
    end
  endfunction

  integer w;
  integer v;

  // p1 group sums
  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      sum[w*WAY_SUM_W+:WAY_SUM_W] = group_sums(sum_row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES]);
    end
  end

  // the last row written comes with its counts, so only the other row is
  // counted and each row is ranked on its own before the select
  reg [CNT_W-1:0] row_count[0:AEG_WAYS-1];
  reg [AEG_WAYS-1:0] row_valid;
  reg [AEG_WAYS-1:0] last_valid;
  reg [KEY_W-1:0] row_key[0:AEG_WAYS-1];
  reg [KEY_W-1:0] last_key[0:AEG_WAYS-1];
  reg [PTR_W-1:0] row_order[0:AEG_WAYS-1];
  reg [PTR_W-1:0] last_order[0:AEG_WAYS-1];
  reg [AEG_WAYS*AEG_WAYS-1:0] row_ahead;
  reg [AEG_WAYS*AEG_WAYS-1:0] last_ahead;
  wire [PTR_W-1:0] row_ptr = row[AEG_ROW_PTR_LSB+:PTR_W];
  wire [PTR_W-1:0] last_ptr = last_row[AEG_ROW_PTR_LSB+:PTR_W];

  // replacement key: invalid first, then fewer presence bits
  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      row_count[w] = sums_count(row_sum[w*WAY_SUM_W+:WAY_SUM_W]);
      row_valid[w] = (row[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV);
      last_valid[w] = (last_row[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV);
      row_key[w] = {row_valid[w], row_valid[w] ? row_count[w] : {CNT_W{1'b0}}};
      last_key[w] = {last_valid[w], last_valid[w] ? last_count[w*CNT_W+:CNT_W] : {CNT_W{1'b0}}};
      row_order[w] = w[PTR_W-1:0] - row_ptr;
      last_order[w] = w[PTR_W-1:0] - last_ptr;
    end
  end

  // bit 8i+v is set when way v ranks ahead of way i, ties broken from the
  // pointer. the order values differ, so one compare per pair decides both bits.
  reg row_lower;
  reg last_lower;

  always @(*) begin
    row_ahead  = {(AEG_WAYS * AEG_WAYS) {1'b0}};
    last_ahead = {(AEG_WAYS * AEG_WAYS) {1'b0}};
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      for (v = w + 1; v < AEG_WAYS; v = v + 1) begin
        row_lower = {row_key[v], row_order[v]} < {row_key[w], row_order[w]};
        last_lower = {last_key[v], last_order[v]} < {last_key[w], last_order[w]};
        row_ahead[w*AEG_WAYS+v] = row_lower;
        row_ahead[v*AEG_WAYS+w] = !row_lower;
        last_ahead[w*AEG_WAYS+v] = last_lower;
        last_ahead[v*AEG_WAYS+w] = !last_lower;
      end
    end
  end

  // select
  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      way_valid[w] = last_sel ? last_valid[w] : row_valid[w];
      way_pres[w] = last_sel ? (last_valid[w] && (|last_row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES])) :
          (row_valid[w] && (|row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES]));
      way_count[w*CNT_W+:CNT_W] = last_sel ? last_count[w*CNT_W+:CNT_W] : row_count[w];
    end
    way_ahead = last_sel ? last_ahead : row_ahead;
  end

endmodule
