module aeg_rfa_rank (
    input  wire [767:0] row,
    output reg  [  7:0] way_valid,
    output reg  [  7:0] way_pres,
    output reg  [ 63:0] way_ahead
);

  `include "aeg_defs.vh"

  localparam CNT_W = AEG_LIDX_W + 1;
  localparam KEY_W = CNT_W + 1;
  localparam PTR_W = AEG_WAY_W;

  // replacement key: invalid first, then fewer presence bits
  reg [AEG_LINES-1:0] pres;
  reg [CNT_W-1:0] count;
  reg [KEY_W-1:0] key[0:AEG_WAYS-1];
  reg [PTR_W-1:0] order[0:AEG_WAYS-1];
  wire [PTR_W-1:0] ptr = row[AEG_ROW_PTR_LSB+:PTR_W];
  integer w;
  integer v;
  integer l;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      pres = row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES];
      way_valid[w] = (row[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W] != AEG_RS_INV);
      way_pres[w] = way_valid[w] && (|pres);
      count = {CNT_W{1'b0}};
      for (l = 0; l < AEG_LINES; l = l + 1) begin
        count = count + {{(CNT_W - 1) {1'b0}}, pres[l]};
      end
      key[w]   = {way_valid[w], way_valid[w] ? count : {CNT_W{1'b0}}};
      order[w] = w[PTR_W-1:0] - ptr;
    end
  end

  // bit 8i+v is set when way v ranks ahead of way i, ties broken from the pointer
  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      for (v = 0; v < AEG_WAYS; v = v + 1) begin
        way_ahead[w*AEG_WAYS+v] = (v != w) &&
            ((key[v] < key[w]) || ((key[v] == key[w]) && (order[v] < order[w])));
      end
    end
  end

endmodule
