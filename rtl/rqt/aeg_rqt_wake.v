module aeg_rqt_wake #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter REGION_LSB = 6,
    parameter BANKSET_W = 10,
    parameter TICK_W = 7
) (
    input wire clk,
    input wire rst_n,

    // reads that finished
    input wire [N-1:0] in_done,
    input wire [N*LINE_W-1:0] trk_addr,
    output wire done_any,
    output wire [N-1:0] done_oh,

    // wake event of the retired read's set
    output reg wake_valid_q,
    output reg [BANKSET_W-1:0] wake_bankset_q,

    // park time-out
    output wire tick
);

  // one read retires per cycle, and its set is woken
  /* verilator lint_off UNUSEDSIGNAL */
  // the set is taken with the one-hot pick
  wire [ID_W-1:0] done_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // finished reads are registered, less the one retired in the same cycle
  reg [N-1:0] done_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready_q <= {N{1'b0}};
    end else begin
      done_ready_q <= in_done & ~done_oh;
    end
  end

  aeg_rr_pick #(
      .N(N),
      .W(ID_W),
      .ADVANCE_PREFIX(1)
  ) u_done_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(done_ready_q),
      .advance(1'b1),
      .any(done_any),
      .idx(done_id),
      .onehot(done_oh)
  );

  reg [BANKSET_W-1:0] done_bankset;
  integer b;
  always @(*) begin
    done_bankset = {BANKSET_W{1'b0}};
    for (b = 0; b < N; b = b + 1) begin
      done_bankset = done_bankset |
          (trk_addr[b*LINE_W+REGION_LSB+:BANKSET_W] & {BANKSET_W{done_oh[b]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q   <= 1'b0;
      wake_bankset_q <= {BANKSET_W{1'b0}};
    end else begin
      wake_valid_q <= done_any;
      if (done_any) begin
        wake_bankset_q <= done_bankset;
      end
    end
  end

  // shared tick for the park time-out
  reg [TICK_W-1:0] tick_q;
  assign tick = &tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= {TICK_W{1'b0}};
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

endmodule
