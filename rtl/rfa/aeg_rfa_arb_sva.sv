module aeg_rfa_arb_sva (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable,
    input logic [4:0] src_valid,
    input logic [4:0] src_ready,
    input logic [3:0] bank_full,
    input logic last_valid,
    input logic [9:0] last_bankset,
    input logic grant_valid,
    input logic [9:0] grant_bankset
);

  `include "aeg_defs.vh"

  localparam SRC_N = 5;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] ONE = 1;
  localparam [WAIT_W-1:0] LIMIT = AEG_STARVE_LIMIT;
  localparam [WAIT_W-1:0] SWEEP_LIMIT = 24;
  localparam SRC_SWP = 4;

  // cycles a source has waited while every bank had room
  wire counted = enable && (bank_full == 4'd0);
  logic [WAIT_W-1:0] wait_q[SRC_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SRC_N; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SRC_N; i++) begin
        if (!src_valid[i] || src_ready[i]) begin
          wait_q[i] <= '0;
        end else if (counted && wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + ONE;
        end
      end
    end
  end

  // every source below the first is granted within its limit, the sweep
  // within a longer one
  genvar s;
  generate
    for (s = 1; s < SRC_N; s++) begin : g_source
      localparam [WAIT_W-1:0] BOUND = (s == SRC_SWP) ? SWEEP_LIMIT : LIMIT;

      a_arb_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(src_valid[s] && !src_ready[s] && counted) || wait_q[s] < BOUND - ONE);
    end
  endgenerate


  // an op never follows one of its own set in the next cycle, so the
  // pipeline's forwards see every earlier op of the set
  a_arb_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(grant_valid && last_valid) || grant_bankset != last_bankset);

endmodule

`ifndef FORMAL
bind aeg_rfa_arb aeg_rfa_arb_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .bank_full(bank_full),
    .last_valid(last_valid),
    .last_bankset({last_set, last_bank}),
    .grant_valid(grant_valid),
    .grant_bankset(grant_op[AEG_OP_ADDR_LSB+AEG_LA_BANK_LSB+:10])
);
`endif
