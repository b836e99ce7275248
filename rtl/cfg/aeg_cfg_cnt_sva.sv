module aeg_cfg_cnt_sva (
    input wire clk,
    input wire rst_n,
    input wire [12:0] event_q,
    input wire to_llc_q,
    input wire rsp_taken_q,
    input wire [9:0] owed_q,
    input wire [9:0] owed_add,
    input wire cnt_llc_idle
);

  // 48 snoop trackers and 4 slots of 64 lines
  localparam [9:0] OWED_MAX = 10'd304;

  localparam EV_LOOKUP = 0;
  localparam EV_HIT = 1;
  localparam EV_MISS = 2;
  localparam EV_ALLOC = 3;
  localparam EV_SNOOP_NO_LLC = 10;

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  wire off = !rst_n || !armed;

  // outstanding llc work never wraps
  a_owed_underflow :
  assert property (@(posedge clk) disable iff (off) rsp_taken_q |-> (owed_q + owed_add) != 10'd0);
  a_owed_bound :
  assert property (@(posedge clk) disable iff (off) owed_q <= OWED_MAX);
  a_idle_means_zero :
  assert property (@(posedge clk) disable iff (off) cnt_llc_idle |-> owed_q == 10'd0);

  // a lookup is a hit or a miss, and an allocation is a miss
  a_hit_or_miss :
  assert property (@(posedge clk) disable iff (off)
      event_q[EV_LOOKUP] == (event_q[EV_HIT] ^ event_q[EV_MISS]));
  a_alloc_missed :
  assert property (@(posedge clk) disable iff (off) event_q[EV_ALLOC] |-> event_q[EV_MISS]);
  a_snoop_split :
  assert property (@(posedge clk) disable iff (off) !(to_llc_q && event_q[EV_SNOOP_NO_LLC]));

endmodule

bind aeg_cfg_cnt aeg_cfg_cnt_sva u_sva (.*);
