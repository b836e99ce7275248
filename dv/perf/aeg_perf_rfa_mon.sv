module aeg_perf_rfa_mon (
    input logic clk,
    input logic rst_n,
    input logic [1:0] socket_id,
    input logic init_done,
    input logic epoch,
    input logic [4:0] src_valid,
    input logic [4:0] src_ready,
    input logic [334:0] src_op,
    input logic valid_p1,
    input logic [9:0] bankset_p1,
    input logic kill_p1,
    input logic [3:0] bank_full
);

  import aeg_perf_pkg::*;

  localparam int SRC_N = 5;
  localparam int OP_W = 67;
  localparam int BANKSET_LSB = 10;

  int segment = 0;
  logic last_epoch = 1'b0;

  // one cause per cycle in which an op waits and none is taken
  always @(posedge clk) begin
    bit eligible;
    bit full;
    bit held;
    bit held_by_kill;
    int cause;
    if (!stall_on) begin
      segment = 0;
    end else if (rst_n && init_done) begin
      if (epoch != last_epoch && segment < STALL_SEGMENTS - 1) segment++;
      if ((|src_valid) && !(|src_ready)) begin
        eligible = 0;
        full = 0;
        held = 0;
        for (int i = 0; i < SRC_N; i++) begin
          logic [9:0] bankset;
          bit same;
          if (!src_valid[i]) continue;
          bankset = src_op[i*OP_W+BANKSET_LSB+:10];
          same = valid_p1 && (bankset == bankset_p1);
          if (same) held = 1;
          else if (bank_full[bankset[1:0]]) full = 1;
          else eligible = 1;
        end
        held_by_kill = held && kill_p1;
        if (eligible) cause = STALL_URGENT;
        else if (full) cause = STALL_FULL;
        else if (held_by_kill) cause = STALL_CANCEL;
        else if (held) cause = STALL_SAME_SET;
        else cause = STALL_OTHER;
        stall_cycles[socket_id][segment][cause]++;
      end
      stall_busy[socket_id][segment] += (|src_valid) ? 1 : 0;
    end
    last_epoch = epoch;
  end

endmodule

bind aeg_rfa aeg_perf_rfa_mon u_perf_rfa_mon (
    .clk(clk),
    .rst_n(rst_n),
    .socket_id(socket_id),
    .init_done(rfa_init_done),
    .epoch(cfg_epoch),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .src_op(src_op),
    .valid_p1(valid_p1),
    .bankset_p1({set_p1, bank_p1}),
    .kill_p1(kill_p1),
    .bank_full(bank_full)
);
