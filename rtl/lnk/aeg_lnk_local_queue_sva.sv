module aeg_lnk_local_queue_sva (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic pick,
    input logic offer_valid,
    input logic [79:0] offer_msg,
    input logic room_q,
    input logic home_valid,
    input logic home_ready,
    input logic [79:0] home_msg
);

  localparam CNT_W = 4;
  localparam [CNT_W-1:0] ONE = 1;

  wire take = offer_valid && room_q;
  wire give = home_valid && home_ready;

  // requests taken and not yet given to the home
  logic [CNT_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (take ? ONE : '0) - (give ? ONE : '0);
    end
  end

  // one tracked request and the number of requests ahead of it; a request
  // that passes straight through is checked in its own cycle
  logic busy_q;
  logic [CNT_W-1:0] ahead_q;
  logic [79:0] msg_q;
  wire passed = take && give && (held_q == '0);
  wire leave = busy_q && give && (ahead_q == '0);
  wire start = pick && take && !passed && (!busy_q || leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      ahead_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      ahead_q <= held_q - (give ? ONE : '0);
    end else if (leave) begin
      busy_q <= 1'b0;
    end else if (busy_q && give) begin
      ahead_q <= ahead_q - ONE;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      msg_q <= offer_msg;
    end
  end

  // nothing reaches the home that was not taken, in order and once
  a_local_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !home_valid || held_q != '0 || take);
  a_local_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !passed || home_msg == offer_msg);
  a_local_track_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q || ahead_q < held_q);
  a_local_track_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q || ahead_q != '0 || (home_valid && home_msg == msg_q));

endmodule

`ifndef FORMAL
bind aeg_lnk_local_queue aeg_lnk_local_queue_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pick(1'b1),
    .offer_valid(offer_valid),
    .offer_msg(offer_msg),
    .room_q(room_q),
    .home_valid(home_valid),
    .home_ready(home_ready),
    .home_msg(home_msg)
);
`endif
