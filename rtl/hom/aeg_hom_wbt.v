module aeg_hom_wbt (
    input wire clk,
    input wire rst_n,

    // writeback taken
    input wire wb_take,
    input wire [3:0] wb_new,
    input wire [79:0] stg_hit,
    input wire stg_same,
    input wire [5:0] blt_new,
    input wire [6:0] wb_rid,
    input wire [1:0] wb_soc,

    // tracker events
    input wire [79:0] hld_release,
    input wire go_load,
    input wire [3:0] go_wb,
    input wire data_valid,
    input wire [3:0] data_wb,
    input wire data_cancel,
    input wire wsel_valid,
    input wire [3:0] wsel_wb,
    input wire wack_valid,
    input wire [3:0] wack_wb,

    // state
    output reg [15:0] wb_live_q,
    output reg [15:0] wb_wait_q,
    output reg [15:0] wb_gsel_q,
    output reg [15:0] wb_data_q,
    output reg [15:0] wb_cancel_q,
    output reg [15:0] wb_wsel_q,
    output wire [15:0] wb_done,
    output wire [16*7-1:0] wb_rid_flat,
    output wire [16*2-1:0] wb_soc_flat
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WB_N = AEG_HOM_WB_N;
  localparam WB_W = 4;
  localparam BLT_W = AEG_HOM_W;
  localparam HLD_W = 7;
  localparam HLD_N = AEG_BLT_N + AEG_HOM_WB_N;
  localparam SRC_W = AEG_SOCK_W;
  localparam RID_W = AEG_RQT_W;

  reg [WB_N-1:0] wb_wack_q;
  reg [HLD_W-1:0] wb_pred_q[0:WB_N-1];
  reg [RID_W-1:0] wb_rid_q[0:WB_N-1];
  reg [SRC_W-1:0] wb_soc_q[0:WB_N-1];

  wire [(1<<HLD_W)-1:0] hld_release_all = {{((1 << HLD_W) - HLD_N) {1'b0}}, hld_release};

  // arrival stage
  // the table is searched in the cycle after arrival, and the new tracker is
  // taken at the end of that cycle, so the late local request only loads
  // this stage
  reg stg_valid_q;
  reg [WB_W-1:0] stg_wb_q;
  reg [BLT_W-1:0] stg_blt_q;
  reg [RID_W-1:0] stg_rid_q;
  reg [SRC_W-1:0] stg_soc_q;
  reg [HLD_W-1:0] stg_pred;
  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_valid_q <= 1'b0;
      stg_wb_q    <= {WB_W{1'b0}};
      stg_blt_q   <= {BLT_W{1'b0}};
    end else begin
      stg_valid_q <= wb_take;
      stg_wb_q    <= wb_new;
      stg_blt_q   <= blt_new;
    end
  end

  always @(posedge clk) begin
    stg_rid_q <= wb_rid;
    stg_soc_q <= wb_soc;
  end

  // one tail per line, so the hit is one-hot
  always @* begin
    stg_pred = {HLD_W{1'b0}};
    for (h = 0; h < HLD_N; h = h + 1) begin
      if (stg_hit[h]) begin
        stg_pred = stg_pred | h[HLD_W-1:0];
      end
    end
    if (stg_same) begin
      stg_pred = {1'b0, stg_blt_q};
    end
  end

  wire stg_wait = stg_same | (|(stg_hit & ~hld_release));

  integer w;

  genvar g;
  generate
    for (g = 0; g < WB_N; g = g + 1) begin : g_wb_flat
      assign wb_rid_flat[g*RID_W+:RID_W] = wb_rid_q[g];
      assign wb_soc_flat[g*SRC_W+:SRC_W] = wb_soc_q[g];
    end
  endgenerate

  assign wb_done = wb_live_q & wb_data_q & (wb_cancel_q | wb_wack_q);

  // tracker state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_live_q   <= {WB_N{1'b0}};
      wb_wait_q   <= {WB_N{1'b0}};
      wb_gsel_q   <= {WB_N{1'b0}};
      wb_data_q   <= {WB_N{1'b0}};
      wb_cancel_q <= {WB_N{1'b0}};
      wb_wsel_q   <= {WB_N{1'b0}};
      wb_wack_q   <= {WB_N{1'b0}};
      for (w = 0; w < WB_N; w = w + 1) begin
        wb_pred_q[w] <= {HLD_W{1'b0}};
      end
    end else begin
      for (w = 0; w < WB_N; w = w + 1) begin
        if (wb_done[w]) begin
          wb_live_q[w]   <= 1'b0;
          wb_gsel_q[w]   <= 1'b0;
          wb_data_q[w]   <= 1'b0;
          wb_cancel_q[w] <= 1'b0;
          wb_wsel_q[w]   <= 1'b0;
          wb_wack_q[w]   <= 1'b0;
        end
        if (wb_wait_q[w] & hld_release_all[wb_pred_q[w]]) begin
          wb_wait_q[w] <= 1'b0;
        end
      end
      if (stg_valid_q) begin
        wb_live_q[stg_wb_q] <= 1'b1;
        wb_wait_q[stg_wb_q] <= stg_wait;
        wb_pred_q[stg_wb_q] <= stg_pred;
      end
      if (go_load) begin
        wb_gsel_q[go_wb] <= 1'b1;
      end
      if (data_valid) begin
        wb_data_q[data_wb]   <= 1'b1;
        wb_cancel_q[data_wb] <= data_cancel;
      end
      if (wsel_valid) begin
        wb_wsel_q[wsel_wb] <= 1'b1;
      end
      if (wack_valid & wb_live_q[wack_wb]) begin
        wb_wack_q[wack_wb] <= 1'b1;
      end
    end
  end

  // tracker fields
  always @(posedge clk) begin
    if (stg_valid_q) begin
      wb_rid_q[stg_wb_q] <= stg_rid_q;
      wb_soc_q[stg_wb_q] <= stg_soc_q;
    end
  end

endmodule
