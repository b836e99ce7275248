module fv_lnk_local (
    input logic clk,
    input logic pick,
    input logic init_done,
    input logic offer_valid,
    input logic [1:0] offer_low,
    input logic home_ready
);

  logic rst_n = 1'b0;

  // two message bits are enough to tell the tracked request from the others,
  // because the queue moves every bit alike
  wire [79:0] offer_msg = {78'd0, offer_low};

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic room_q;
  logic home_valid;
  logic [79:0] home_msg;

  aeg_lnk_local_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .offer_valid(offer_valid),
      .offer_msg(offer_msg),
      .room_q(room_q),
      .home_valid(home_valid),
      .home_ready(home_ready),
      .home_msg(home_msg)
  );

  aeg_lnk_local_queue_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .pick(pick),
      .offer_valid(offer_valid),
      .offer_msg(offer_msg),
      .room_q(room_q),
      .home_valid(home_valid),
      .home_ready(home_ready),
      .home_msg(home_msg)
  );

  // the filter walk ends once
  logic init_seen_q = 1'b0;

  always_ff @(posedge clk) init_seen_q <= init_seen_q || init_done;

  always @* begin
    if (init_seen_q) begin
      assume (init_done);
    end
  end

endmodule
