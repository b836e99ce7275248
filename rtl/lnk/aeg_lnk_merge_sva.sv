module aeg_lnk_merge_sva #(
    parameter SOURCES = 4
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic pick,
    input logic [SOURCES-1:0] in_valid,
    input logic [SOURCES-1:0] in_grant,
    input logic [SOURCES*80-1:0] in_msg,
    input logic [SOURCES*2-1:0] in_src,
    input logic [SOURCES*512-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [79:0] out_msg,
    input logic [1:0] out_src,
    input logic [511:0] out_data
);

  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] ONE = 1;

  // a source is served in every cycle that the output can load, so it
  // waits for at most every other source once
  wire open = !out_valid || out_ready;
  logic [WAIT_W-1:0] wait_q[SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SOURCES; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (!in_valid[i] || in_grant[i]) begin
          wait_q[i] <= '0;
        end else if (open && wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + ONE;
        end
      end
    end
  end

  // the granted message, held in the output register until taken
  logic [SOURCES-1:0] grant_low;
  logic [79:0] grant_msg;
  logic [1:0] grant_src;
  logic [511:0] grant_data;

  always_comb begin
    grant_low  = in_grant & (~in_grant + 1'b1);
    grant_msg  = '0;
    grant_src  = '0;
    grant_data = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (grant_low[i]) begin
        grant_msg  = in_msg[i*80+:80];
        grant_src  = in_src[i*2+:2];
        grant_data = in_data[i*512+:512];
      end
    end
  end

  logic held_q;
  logic busy_q;
  logic [79:0] msg_q;
  logic [1:0] src_q;
  logic [511:0] data_q;
  wire leave = out_valid && out_ready;
  wire start = pick && (in_grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      held_q <= (held_q && !leave) || (in_grant != '0);
      if (start) begin
        busy_q <= 1'b1;
      end else if (leave) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      msg_q  <= grant_msg;
      src_q  <= grant_src;
      data_q <= grant_data;
    end
  end

  genvar s;
  generate
    for (s = 0; s < SOURCES; s++) begin : g_source
      a_merge_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(in_valid[s] && open && !in_grant[s]) || wait_q[s] < WAIT_W'(SOURCES - 1));
    end
  endgenerate

  // one grant, only to a waiting source and only when the output can load
  a_merge_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_grant & (in_grant - 1'b1)) == '0 && (in_grant & ~in_valid) == '0 &&
      (open || in_grant == '0));

  // every granted message leaves once, unchanged
  a_merge_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == held_q);
  a_merge_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_q || (out_msg == msg_q && out_src == src_q && out_data == data_q));

endmodule

`ifndef FORMAL
bind aeg_lnk_merge aeg_lnk_merge_sva #(
    .SOURCES(SOURCES)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pick(1'b1),
    .in_valid(in_valid),
    .in_grant(in_grant),
    .in_msg(in_msg),
    .in_src(in_src),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_msg(out_msg),
    .out_src(out_src),
    .out_data(out_data)
);
`endif
