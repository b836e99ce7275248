module aeg_rqt_cov #(
    parameter N = 96,
    parameter SOCKS = 4
) (
    input wire clk,
    input wire rst_n,

    // snoop results and the trackers they mark
    input wire snp_res,
    input wire [1:0] res_rstate,
    input wire [N-1:0] snp_region,
    input wire [N-1:0] looked,
    input wire [N-1:0] mark_set,
    input wire [N*SOCKS-1:0] sset,

    // new dependency rows and tracker epochs
    input wire [2:0] dep_write,
    input wire [3*7-1:0] dep_id,
    input wire [3*N-1:0] dep_rows,
    input wire [N-1:0] epoch
);

  localparam [1:0] PRIVATE = 2'd3;

  wire [N-1:0] unsnooped;
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_trk
      assign unsnooped[i] = sset[i*SOCKS+:SOCKS] == {SOCKS{1'b0}};
    end
  endgenerate

  wire downgrade = snp_res && (res_rstate == PRIVATE);

  // older trackers of the line whose epoch differs from the new one
  reg [2:0] mixed;
  integer s;
  always @(*) begin
    for (s = 0; s < 3; s = s + 1) begin
      mixed[s] = dep_write[s] &&
          (|(dep_rows[s*N+:N] & (epoch[dep_id[s*7+:7]] ? ~epoch : epoch)));
    end
  end

  replay_unsnooped: cover property (@(posedge clk) disable iff (!rst_n)
      |(mark_set & unsnooped));
  replay_downgrade: cover property (@(posedge clk) disable iff (!rst_n)
      downgrade && |mark_set);
  replay_missing_sharer: cover property (@(posedge clk) disable iff (!rst_n)
      |(mark_set & ~unsnooped));
  downgrade_meets_unsnooped: cover property (@(posedge clk) disable iff (!rst_n)
      downgrade && |(snp_region & looked & unsnooped));
  epochs_on_line: cover property (@(posedge clk) disable iff (!rst_n)
      |mixed);
  epochs_on_line_read: cover property (@(posedge clk) disable iff (!rst_n)
      mixed[2]);

endmodule
