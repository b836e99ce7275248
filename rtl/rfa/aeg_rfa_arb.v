module aeg_rfa_arb (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // sources, index 0 has the highest priority
    input  wire [  4:0] src_valid,
    input  wire [334:0] src_op,
    output wire [  4:0] src_ready,

    // hazards
    input wire last_valid,
    input wire [1:0] last_bank,
    input wire [7:0] last_set,
    input wire [3:0] bank_full,

    // p0 op
    output wire grant_valid,
    output reg [66:0] grant_op
);

  `include "aeg_defs.vh"

  localparam SRC_N = 5;
  localparam SRC_FG_N = 4;
  localparam SRC_SWP = 4;
  localparam CNT_W = 5;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_ONE = 1;

  // an urgent source bars the others, and up to four urgent sources take two
  // cycles each at worst, which keeps every grant inside AEG_STARVE_LIMIT
  localparam [CNT_W-1:0] URGENT_WAIT = 6;

  // a sweep waits longer before it turns urgent, so while foreground ops are
  // offered it takes about one slot in 14 and is still granted within 24 cycles
  localparam [CNT_W-1:0] SWEEP_WAIT = 12;

  reg [CNT_W-1:0] starve_q[0:SRC_N-1];
  reg [AEG_OP_W-1:0] op[0:SRC_N-1];
  reg [AEG_BANK_W-1:0] op_bank[0:SRC_N-1];
  reg [AEG_SET_W-1:0] op_set[0:SRC_N-1];
  reg [SRC_N-1:0] eligible;
  reg [SRC_N-1:0] urgent;
  reg [CNT_W-1:0] urgent_wait;
  integer i;
  integer j;

  // eligibility
  always @(*) begin
    for (i = 0; i < SRC_N; i = i + 1) begin
      op[i] = src_op[i*AEG_OP_W+:AEG_OP_W];
      op_bank[i] = op[i][AEG_OP_ADDR_LSB+AEG_LA_BANK_LSB+:AEG_BANK_W];
      op_set[i] = op[i][AEG_OP_ADDR_LSB+AEG_LA_SET_LSB+:AEG_SET_W];
      eligible[i] = enable && src_valid[i] && !bank_full[op_bank[i]] &&
          !(last_valid && (op_bank[i] == last_bank) && (op_set[i] == last_set));
      urgent_wait = (i == SRC_SWP) ? SWEEP_WAIT : URGENT_WAIT;
      urgent[i] = enable && src_valid[i] && (i != 0) && (starve_q[i] >= urgent_wait);
    end
  end

  // oldest urgent source, lower index on a tie
  reg [SRC_N-1:0] urgent_pick;

  always @(*) begin
    for (i = 0; i < SRC_N; i = i + 1) begin
      urgent_pick[i] = urgent[i];
      for (j = 0; j < SRC_N; j = j + 1) begin
        if ((j != i) && urgent[j] &&
            ((starve_q[j] > starve_q[i]) || ((starve_q[j] == starve_q[i]) && (j < i)))) begin
          urgent_pick[i] = 1'b0;
        end
      end
    end
  end

  // sweeps yield to every eligible foreground op
  wire fg_eligible = |eligible[SRC_FG_N-1:0];
  wire [SRC_N-1:0] open = {eligible[SRC_SWP] && !fg_eligible, eligible[SRC_FG_N-1:0]};
  wire [SRC_N-1:0] first_open = open & (~open + {{(SRC_N - 1) {1'b0}}, 1'b1});

  // an urgent op held by its set or a full bank lets foreground ops to other banks pass
  reg [AEG_BANK_W-1:0] urgent_bank;

  always @(*) begin
    urgent_bank = {AEG_BANK_W{1'b0}};
    for (i = 0; i < SRC_N; i = i + 1) begin
      if (urgent_pick[i]) begin
        urgent_bank = urgent_bank | op_bank[i];
      end
    end
  end

  reg [SRC_N-1:0] passing;

  always @(*) begin
    for (i = 0; i < SRC_N; i = i + 1) begin
      passing[i] = eligible[i] && (i != SRC_SWP) && (op_bank[i] != urgent_bank);
    end
  end

  wire [SRC_N-1:0] urgent_grant = urgent_pick & eligible;
  wire [SRC_N-1:0] first_passing = passing & (~passing + {{(SRC_N - 1) {1'b0}}, 1'b1});

  // grant
  wire [SRC_N-1:0] grant = !(|urgent) ? first_open : ((|urgent_grant) ? urgent_grant : first_passing);

  always @(*) begin
    grant_op = {AEG_OP_W{1'b0}};
    for (i = 0; i < SRC_N; i = i + 1) begin
      if (grant[i]) begin
        grant_op = grant_op | op[i];
      end
    end
  end

  assign grant_valid = |grant;
  assign src_ready   = grant;

  // starvation counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SRC_N; i = i + 1) begin
        starve_q[i] <= {CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SRC_N; i = i + 1) begin
        if (!src_valid[i] || grant[i] || (i == 0)) begin
          starve_q[i] <= {CNT_W{1'b0}};
        end else if (enable && (starve_q[i] != CNT_MAX)) begin
          starve_q[i] <= starve_q[i] + CNT_ONE;
        end
      end
    end
  end

endmodule
