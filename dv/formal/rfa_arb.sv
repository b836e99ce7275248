module fv_rfa_arb (
    input logic clk,
    input logic enable,
    input logic [4:0] src_valid,
    input logic [14:0] src_bankset,
    input logic [3:0] bank_full
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // only the bank and set of an op reach the arbiter's choice, and of the set
  // only whether it equals that of the op granted before, which one set bit
  // can show for every source at once
  logic [334:0] src_op;

  always_comb begin
    src_op = '0;
    for (int i = 0; i < 5; i++) begin
      src_op[i*67+10+:3] = src_bankset[i*3+:3];
    end
  end

  logic [4:0] src_ready;
  logic grant_valid;
  logic [66:0] grant_op;

  // the op granted in one cycle is the p1 op of the next, as in the filter
  logic last_valid;
  logic [1:0] last_bank;
  logic [7:0] last_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_bank <= 2'd0;
      last_set <= 8'd0;
    end else begin
      last_valid <= grant_valid;
      if (grant_valid) begin
        last_bank <= grant_op[11:10];
        last_set <= grant_op[19:12];
      end
    end
  end

  aeg_rfa_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .src_valid(src_valid),
      .src_op(src_op),
      .src_ready(src_ready),
      .last_valid(last_valid),
      .last_bank(last_bank),
      .last_set(last_set),
      .bank_full(bank_full),
      .grant_valid(grant_valid),
      .grant_op(grant_op)
  );

  aeg_rfa_arb_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .bank_full(bank_full),
      .last_valid(last_valid),
      .last_bankset({last_set, last_bank}),
      .grant_valid(grant_valid),
      .grant_bankset(grant_op[19:10])
  );

  // a waiting source keeps its op, as on every channel. the arbiter lets an op
  // of another bank pass a held urgent one, and an op that changed while it
  // waited could then meet the set of every op that passed it
  logic [4:0] held_q;
  logic [14:0] held_bankset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= src_valid & ~src_ready;
    end
  end

  always_ff @(posedge clk) held_bankset_q <= src_bankset;

  always @* begin
    for (int i = 0; i < 5; i++) begin
      if (held_q[i]) begin
        assume (src_valid[i] && src_bankset[i*3+:3] == held_bankset_q[i*3+:3]);
      end
    end
  end

  // the filter walk ends once
  logic enable_seen_q = 1'b0;

  always_ff @(posedge clk) enable_seen_q <= enable_seen_q || enable;

  always @* begin
    if (enable_seen_q) begin
      assume (enable);
    end
  end

endmodule
