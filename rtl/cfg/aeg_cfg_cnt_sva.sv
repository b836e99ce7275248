module aeg_cfg_cnt_sva (
    input wire clk,
    input wire rst_n,
    input wire [12:0] event_q
);

  localparam EV_LOOKUP = 0;
  localparam EV_HIT = 1;
  localparam EV_MISS = 2;
  localparam EV_ALLOC = 3;

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  wire off = !rst_n || !armed;

  // a lookup is a hit or a miss, and an allocation is a miss
  a_hit_or_miss :
  assert property (@(posedge clk) disable iff (off)
      event_q[EV_LOOKUP] == (event_q[EV_HIT] ^ event_q[EV_MISS]));
  a_alloc_missed :
  assert property (@(posedge clk) disable iff (off) event_q[EV_ALLOC] |-> event_q[EV_MISS]);

endmodule

bind aeg_cfg_cnt aeg_cfg_cnt_sva u_sva (.*);
