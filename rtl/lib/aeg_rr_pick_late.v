module aeg_rr_pick_late #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] req,
    input wire [N-1:0] late_hot,
    input wire late_en,
    input wire late_req,
    output wire take,
    output wire late_take,
    output wire [N-1:0] early_hot,
    output wire [N-1:0] grant
);

  `include "aeg_prefix.vh"

  reg [N-1:0] mask_q;

  // lowest request at or above the priority, else the lowest request
  function [N-1:0] first_from;
    input [N-1:0] pool_req;
    input [N-1:0] mask;
    reg [N-1:0] pool;
    begin
      pool = (|(pool_req & mask)) ? (pool_req & mask) : pool_req;
      first_from = pool & ~below(pool);
    end
  endfunction

  // the late requester's valid comes too late for a pick of its own, so the
  // pick is made without it and with it, and the valid only chooses
  wire [N-1:0] early_req = req & ~late_hot;
  wire late_first = |(first_from(early_req | (late_hot & {N{late_en}}), mask_q) & late_hot);

  assign early_hot = first_from(early_req, mask_q);
  assign late_take = late_first & late_req;
  assign take = late_take | (|early_req);

  // the late valid is in the last gate of the grant
  assign grant = (late_hot & {N{late_req & late_first}}) | (early_hot & ~{N{late_first & late_req}});

  // priority moves past the last grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b0}};
    end else if (take) begin
      mask_q <= below(late_take ? late_hot : early_hot);
    end
  end

endmodule
