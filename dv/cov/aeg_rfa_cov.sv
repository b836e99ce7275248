module aeg_rfa_cov (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,

    // row forwarding into p1
    input wire valid_p1,
    input wire [3:0] type_p1,
    input wire fwd_buffer,
    input wire fwd_last,

    // p3 merge outcome
    input wire valid_p3,
    input wire [3:0] type_p3,
    input wire [767:0] row_p3,
    input wire [7:0] hit_p3,
    input wire [767:0] rse_row,
    input wire rse_row_write,

    // set reservations
    input wire [3:0] rsv_valid,
    input wire [3:0] rsv_sweep,
    input wire rsv_wake,
    input wire rsv_pass,
    input wire rsv_pass_sweep,
    input wire rsv_assign,

    // result bus
    input wire res_valid,
    input wire [3:0] res_type,
    input wire res_retry,
    input wire res_park_slot,
    input wire [3:0] res_sset,
    input wire [1:0] res_rstate,
    input wire res_filter_en,
    input wire res_swp_pinned
);

  localparam ENT_W = 95;
  localparam ST_LSB = 93;
  localparam [1:0] UNKNOWN = 2'd1;
  localparam [1:0] SHARED = 2'd2;
  localparam [1:0] PRIVATE = 2'd3;
  localparam [3:0] OP_RD_SHARED = 4'd1;
  localparam [3:0] OP_RD_OWN = 4'd2;
  localparam [3:0] OP_MERGE = 4'd5;
  localparam [3:0] OP_SWP_WAY = 4'd8;
  localparam [3:0] OP_INIT = 4'd15;

  // state of the merged way before and after p3
  reg [1:0] old_state;
  reg [1:0] new_state;
  integer w;
  always @(*) begin
    old_state = 2'd0;
    new_state = 2'd0;
    for (w = 0; w < 8; w = w + 1) begin
      if (hit_p3[w]) begin
        old_state = row_p3[w*ENT_W+ST_LSB+:2];
        new_state = rse_row[w*ENT_W+ST_LSB+:2];
      end
    end
  end

  wire merge_p3 = valid_p3 && (type_p3 == OP_MERGE) && rse_row_write;
  wire op_p1 = valid_p1 && (type_p1 != OP_INIT);
  wire res_read = res_valid && ((res_type == OP_RD_SHARED) || (res_type == OP_RD_OWN)) &&
      !res_retry && !res_park_slot;
  wire [3:0] own = 4'd1 << socket_id;

  // reservations taken in this cycle
  reg [3:0] rsv_valid_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= 4'd0;
    end else begin
      rsv_valid_q <= rsv_valid;
    end
  end
  wire [3:0] rsv_new = rsv_valid & ~rsv_valid_q;

  snoop_suppressed_private: cover property (@(posedge clk) disable iff (!rst_n)
      res_read && res_filter_en && (res_rstate == PRIVATE) && ((res_sset & ~own) == 4'd0));
  relearn_private: cover property (@(posedge clk) disable iff (!rst_n)
      merge_p3 && (old_state == UNKNOWN) && (new_state == PRIVATE));
  shared_to_private: cover property (@(posedge clk) disable iff (!rst_n)
      merge_p3 && (old_state == SHARED) && (new_state == PRIVATE));
  way_sweep_pinned: cover property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_type == OP_SWP_WAY) && res_swp_pinned);
  forward_write_buffer: cover property (@(posedge clk) disable iff (!rst_n)
      op_p1 && fwd_buffer && !fwd_last);
  forward_last_write: cover property (@(posedge clk) disable iff (!rst_n)
      op_p1 && fwd_last);
  reservation_read: cover property (@(posedge clk) disable iff (!rst_n)
      |(rsv_new & ~rsv_sweep));
  reservation_sweep: cover property (@(posedge clk) disable iff (!rst_n)
      |(rsv_new & rsv_sweep));
  reservation_released: cover property (@(posedge clk) disable iff (!rst_n)
      rsv_wake);
  reservation_passed_read: cover property (@(posedge clk) disable iff (!rst_n)
      rsv_pass && !rsv_pass_sweep);
  reservation_passed_sweep: cover property (@(posedge clk) disable iff (!rst_n)
      rsv_pass && rsv_pass_sweep);
  reservation_assigned: cover property (@(posedge clk) disable iff (!rst_n)
      rsv_assign);

endmodule
