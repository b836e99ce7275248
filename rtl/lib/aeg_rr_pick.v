module aeg_rr_pick #(
    parameter N = 96,
    parameter W = 7,
    parameter ADVANCE_LATE = 0,
    parameter ADVANCE_PREFIX = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire advance,
    output wire any,
    output reg [W-1:0] idx,
    output wire [N-1:0] onehot
);

  `include "aeg_prefix.vh"

  reg [N-1:0] mask_q;

  wire [N-1:0] req_hi = req & mask_q;
  wire use_hi = |req_hi;

  // both candidates in parallel, then the choice
  wire [N-1:0] below_hi = below(req_hi);
  wire [N-1:0] below_all = below(req);
  wire [N-1:0] first_hi = req_hi & ~below_hi;
  wire [N-1:0] first_all = req & ~below_all;

  assign any = |req;
  assign onehot = use_hi ? first_hi : first_all;

  integer k;
  always @(*) begin
    idx = {W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (onehot[k]) begin
        idx = idx | k[W-1:0];
      end
    end
  end

  // priority moves past the last grant
  generate
    if (ADVANCE_LATE != 0) begin : g_late
      // a late advance is registered with its grant and moves the priority
      // one cycle later, so it drives two registers and not the mask; the
      // pick in between still starts at the old priority
      reg adv_q;
      reg [N-1:0] grant_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adv_q   <= 1'b0;
          grant_q <= {N{1'b0}};
          mask_q  <= {N{1'b0}};
        end else begin
          adv_q <= advance && any;
          if (any) begin
            grant_q <= onehot;
          end
          if (adv_q) begin
            mask_q <= below(grant_q);
          end
        end
      end
    end else if (ADVANCE_PREFIX != 0) begin : g_prefix
      // the bits above the grant are those of the prefix that found it, so the
      // mask does not wait for the one-hot result
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {N{1'b0}};
        end else if (advance && any) begin
          mask_q <= use_hi ? below_hi : below_all;
        end
      end
    end else begin : g_now
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {N{1'b0}};
        end else if (advance && any) begin
          mask_q <= below(onehot);
        end
      end
    end
  endgenerate

endmodule
