module aeg_rqt_pool #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter CNT_W = 8,
    parameter WB_RSV = 8,
    parameter BV_RSV = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init,
    input wire cfg_req_enable,

    // sources
    input wire llc_req_valid,
    output wire llc_req_ready,
    input wire [LINE_W-1:0] llc_req_addr,
    input wire llc_wb_valid,
    output wire llc_wb_ready,
    input wire [LINE_W-1:0] llc_wb_addr,
    input wire biv_rsv_valid,
    output wire rqt_rsv_ready,
    input wire [LINE_W-1:0] biv_rsv_addr,
    input wire hold_busy,

    // free tracker picks
    input wire [N-1:0] trk_vld,
    output wire rd_acc,
    output wire wb_acc,
    output wire [ID_W-1:0] rd_id,
    output wire [ID_W-1:0] wb_id,
    output wire [ID_W-1:0] bv_id,
    output wire [N-1:0] alloc_rd,
    output wire [N-1:0] alloc_wb,
    output wire [N-1:0] alloc_bv,

    // retirements per class
    input wire rd_done,
    input wire wb_done,
    input wire wb_data_done,
    input wire bv_done,
    input wire bv_data_done,

    // new trackers, the cycle after acceptance
    output reg fresh_rd_q,
    output reg fresh_wb_q,
    output reg fresh_bv_q,
    output reg [ID_W-1:0] fresh_rd_id_q,
    output reg [ID_W-1:0] fresh_wb_id_q,
    output reg [ID_W-1:0] fresh_bv_id_q,
    output reg [N-1:0] fresh_rd_oh_q,
    output reg [N-1:0] fresh_wb_oh_q,
    output reg [N-1:0] fresh_bv_oh_q,
    output reg [LINE_W-1:0] fresh_rd_addr_q,
    output reg [LINE_W-1:0] fresh_wb_addr_q,
    output reg [LINE_W-1:0] fresh_bv_addr_q
);

  localparam [CNT_W-1:0] POOL = N;
  localparam [CNT_W-1:0] WB_KEEP = WB_RSV;
  localparam [CNT_W-1:0] BV_KEEP = BV_RSV;
  localparam [CNT_W-1:0] ONE = 1;
  localparam [CNT_W-1:0] ZERO = 0;

  `include "aeg_onehot.vh"

  function [N-1:0] reverse;
    input [N-1:0] vec;
    integer k;
    begin
      for (k = 0; k < N; k = k + 1) begin
        reverse[k] = vec[N-1-k];
      end
    end
  endfunction

  // second lowest set bit. one prefix counts to two beside the or, so the read pick
  // does not wait for the writeback pick.
  function [N-1:0] second;
    input [N-1:0] vec;
    integer d;
    reg [N-1:0] one;
    reg [N-1:0] two;
    begin
      one = vec;
      two = {N{1'b0}};
      for (d = 1; d < N; d = d + d) begin
        two = two | (two << d) | (one & (one << d));
        one = one | (one << d);
      end
      second = vec & (one << 1) & ~(two << 1);
    end
  endfunction

  // pool accounting
  reg [CNT_W-1:0] cnt_rd_q;
  reg [CNT_W-1:0] cnt_wb_q;
  reg [CNT_W-1:0] cnt_bv_q;

  // a source that draws beyond the reserves must leave one for each other such source
  function [2:0] rooms;
    input [CNT_W-1:0] rd;
    input [CNT_W-1:0] wb;
    input [CNT_W-1:0] bv;
    reg [CNT_W-1:0] free;
    reg [CNT_W-1:0] wb_left;
    reg [CNT_W-1:0] bv_left;
    reg [CNT_W-1:0] over;
    reg wb_full;
    reg bv_full;
    begin
      free = POOL - rd - wb - bv;
      wb_left = (wb < WB_KEEP) ? WB_KEEP - wb : ZERO;
      bv_left = (bv < BV_KEEP) ? BV_KEEP - bv : ZERO;
      over = free - wb_left - bv_left;
      wb_full = (wb_left == ZERO);
      bv_full = (bv_left == ZERO);
      rooms[2] = (over >= ONE + {{(CNT_W - 1) {1'b0}}, wb_full} + {{(CNT_W - 1) {1'b0}}, bv_full});
      rooms[1] = (free > bv_left);
      rooms[0] = !bv_full || (over >= ONE + {{(CNT_W - 1) {1'b0}}, wb_full});
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire [CNT_W-1:0] free_cnt = POOL - cnt_rd_q - cnt_wb_q - cnt_bv_q;
  wire [CNT_W-1:0] wb_need = (cnt_wb_q < WB_KEEP) ? WB_KEEP - cnt_wb_q : ZERO;
  wire [CNT_W-1:0] bv_need = (cnt_bv_q < BV_KEEP) ? BV_KEEP - cnt_bv_q : ZERO;
  wire [2:0] room_now = rooms(cnt_rd_q, cnt_wb_q, cnt_bv_q);
  /* verilator lint_on UNUSEDSIGNAL */

  // room is registered from the counts after this cycle's acceptances, built for
  // every mix of them. retirements of this cycle are seen one cycle later,
  // which only withholds room.
  reg [2:0] room_q;
  wire [3*8-1:0] room_opt;
  genvar m;
  generate
    for (m = 0; m < 8; m = m + 1) begin : g_room
      assign room_opt[m*3+:3] = rooms(
          cnt_rd_q + {{(CNT_W - 1) {1'b0}}, m[2]},
          cnt_wb_q + {{(CNT_W - 1) {1'b0}}, m[1]},
          cnt_bv_q + {{(CNT_W - 1) {1'b0}}, m[0]}
      );
    end
  endgenerate

  wire rd_room = room_q[2];
  wire wb_room = room_q[1];
  wire bv_room = room_q[0];

  assign llc_req_ready = init && cfg_req_enable && rd_room;
  assign llc_wb_ready = init && wb_room && !hold_busy;
  assign rqt_rsv_ready = init && bv_room;

  assign rd_acc = llc_req_valid && llc_req_ready;
  assign wb_acc = llc_wb_valid && llc_wb_ready;
  wire bv_acc = biv_rsv_valid && rqt_rsv_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 3'b111;
    end else begin
      room_q <= room_opt[{rd_acc, wb_acc, bv_acc}*3+:3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_q <= {CNT_W{1'b0}};
      cnt_wb_q <= {CNT_W{1'b0}};
      cnt_bv_q <= {CNT_W{1'b0}};
    end else begin
      cnt_rd_q <= cnt_rd_q + {{(CNT_W - 1) {1'b0}}, rd_acc} - {{(CNT_W - 1) {1'b0}}, rd_done};
      cnt_wb_q <= cnt_wb_q + {{(CNT_W - 1) {1'b0}}, wb_acc} - {{(CNT_W - 1) {1'b0}}, wb_done} -
          {{(CNT_W - 1) {1'b0}}, wb_data_done};
      cnt_bv_q <= cnt_bv_q + {{(CNT_W - 1) {1'b0}}, bv_acc} - {{(CNT_W - 1) {1'b0}}, bv_done} -
          {{(CNT_W - 1) {1'b0}}, bv_data_done};
    end
  end

  // free tracker picks, distinct whenever their sources may accept together.
  // they come from the trackers free after the last cycle's acceptances, the same
  // set that the registered room counts. that set is registered and the picks are
  // made from it, so the acceptances reach only the register.
  reg [N-1:0] free_q;
  wire [N-1:0] free_next = ~trk_vld & ~alloc_rd & ~alloc_wb & ~alloc_bv;
  wire [N-1:0] wb_pick = lowest(free_q);
  wire [N-1:0] rd_pick = second(free_q);
  wire [N-1:0] bv_pick = reverse(lowest(reverse(free_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {N{1'b1}};
    end else begin
      free_q <= free_next;
    end
  end

  assign wb_id = encode(wb_pick);
  assign rd_id = encode(rd_pick);
  assign bv_id = encode(bv_pick);

  assign alloc_rd = rd_acc ? rd_pick : {N{1'b0}};
  assign alloc_wb = wb_acc ? wb_pick : {N{1'b0}};
  assign alloc_bv = bv_acc ? bv_pick : {N{1'b0}};

  // new trackers for the line search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_rd_q <= 1'b0;
      fresh_wb_q <= 1'b0;
      fresh_bv_q <= 1'b0;
      fresh_rd_id_q <= {ID_W{1'b0}};
      fresh_wb_id_q <= {ID_W{1'b0}};
      fresh_bv_id_q <= {ID_W{1'b0}};
      fresh_rd_oh_q <= {N{1'b0}};
      fresh_wb_oh_q <= {N{1'b0}};
      fresh_bv_oh_q <= {N{1'b0}};
    end else begin
      fresh_rd_q <= rd_acc;
      fresh_wb_q <= wb_acc;
      fresh_bv_q <= bv_acc;
      fresh_rd_id_q <= rd_id;
      fresh_wb_id_q <= wb_id;
      fresh_bv_id_q <= bv_id;
      fresh_rd_oh_q <= alloc_rd;
      fresh_wb_oh_q <= alloc_wb;
      fresh_bv_oh_q <= alloc_bv;
    end
  end

  always @(posedge clk) begin
    fresh_rd_addr_q <= llc_req_addr;
    fresh_wb_addr_q <= llc_wb_addr;
    fresh_bv_addr_q <= biv_rsv_addr;
  end

endmodule
