module aeg_rfa_rsv (
    input wire clk,
    input wire rst_n,

    // p2 op
    input wire valid_p2,
    input wire [3:0] type_p2,
    input wire [6:0] id_p2,
    input wire [9:0] bankset_p2,

    // refusal of a read that does not hold its set's reservation
    output reg block_p3,

    // p3 outcome
    input wire valid_p3,
    input wire [3:0] type_p3,
    input wire [6:0] id_p3,
    input wire [9:0] bankset_p3,
    input wire retry_pinned_p3,
    input wire served_p3,
    input wire swp_pinned_p3,

    // release of a reservation, a wake event for its set
    output reg wake_valid_q,
    output reg [9:0] wake_bankset_q
);

  `include "aeg_defs.vh"

  localparam RSV_N = 4;
  localparam KEY_W = AEG_BANK_W + AEG_SET_W;

  integer e;

  // reservation table
  reg [RSV_N-1:0] rsv_valid_q;
  reg [RSV_N-1:0] rsv_sweep_q;
  reg [KEY_W-1:0] rsv_key_q[0:RSV_N-1];
  reg [AEG_RQT_W-1:0] rsv_id_q[0:RSV_N-1];

  // op classes
  wire read_p2 = (type_p2 == AEG_OP_RD_SHARED) || (type_p2 == AEG_OP_RD_OWN);
  wire read_p3 = (type_p3 == AEG_OP_RD_SHARED) || (type_p3 == AEG_OP_RD_OWN);
  wire swp_evict_p3 = (type_p3 == AEG_OP_SWP_WAY) || (type_p3 == AEG_OP_SWP_FLUSH);

  // p2 match of the op's set
  // only ops of the same set change its entry, and those are at least two
  // cycles apart, so a match taken in p2 still holds in p3
  reg [RSV_N-1:0] match_p2;
  reg [RSV_N-1:0] own_p2;

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      match_p2[e] = rsv_valid_q[e] && (rsv_key_q[e] == bankset_p2);
      own_p2[e] = match_p2[e] && !rsv_sweep_q[e] && (rsv_id_q[e] == id_p2);
    end
  end

  reg held_p3;
  reg [RSV_N-1:0] match_p3;
  reg own_read_p3;
  reg own_swp_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_p3 <= 1'b0;
      held_p3 <= 1'b0;
      match_p3 <= {RSV_N{1'b0}};
      own_read_p3 <= 1'b0;
      own_swp_p3 <= 1'b0;
    end else if (valid_p2) begin
      block_p3 <= read_p2 && (|(match_p2 & ~own_p2));
      held_p3 <= |match_p2;
      match_p3 <= match_p2;
      own_read_p3 <= read_p2 && (|own_p2);
      own_swp_p3 <= |(match_p2 & rsv_sweep_q);
    end
  end

  // p3 take and release
  wire take_read = read_p3 && retry_pinned_p3;
  wire take_swp = swp_evict_p3 && swp_pinned_p3;
  wire [RSV_N-1:0] rsv_free = ~rsv_valid_q;
  wire [RSV_N-1:0] take_pick = rsv_free & (~rsv_free + {{(RSV_N - 1) {1'b0}}, 1'b1});
  wire take = valid_p3 && !held_p3 && (take_read || take_swp);
  wire release_read = own_read_p3 && read_p3 && served_p3;
  wire release_swp = own_swp_p3 && swp_evict_p3 && !swp_pinned_p3;
  wire [RSV_N-1:0] release_mask = (valid_p3 && (release_read || release_swp)) ? match_p3 :
      {RSV_N{1'b0}};
  wire [RSV_N-1:0] take_mask = take ? take_pick : {RSV_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= {RSV_N{1'b0}};
      rsv_sweep_q <= {RSV_N{1'b0}};
    end else begin
      rsv_valid_q <= (rsv_valid_q & ~release_mask) | take_mask;
      for (e = 0; e < RSV_N; e = e + 1) begin
        if (take_mask[e]) begin
          rsv_sweep_q[e] <= take_swp;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q   <= 1'b0;
      wake_bankset_q <= {KEY_W{1'b0}};
    end else begin
      wake_valid_q <= |release_mask;
      if (|release_mask) begin
        wake_bankset_q <= bankset_p3;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      if (take_mask[e]) begin
        rsv_key_q[e] <= bankset_p3;
        rsv_id_q[e]  <= id_p3;
      end
    end
  end

endmodule
