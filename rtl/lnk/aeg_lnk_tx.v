module aeg_lnk_tx (
    input wire clk,
    input wire rst_n,
    input wire rfa_init_done,
    input wire [1:0] socket_id,
    input wire peer_member,

    // requests and snoops
    input wire rd_push,
    input wire wb_push,
    input wire [79:0] req_msg,
    output wire rd_ready,
    output wire wb_ready,
    input wire snp_push,
    input wire [79:0] snp_msg,
    output wire snp_ready,

    // responses and data from the requester, home and snoop responder
    input wire [2:0] rsp_offer,
    output wire [2:0] rsp_grant,
    input wire [3*80-1:0] rsp_msg,
    input wire [2:0] dat_offer,
    output wire [2:0] dat_grant,
    input wire [3*80-1:0] dat_msg,
    input wire [3*512-1:0] dat_data,

    // from the receive side
    input wire init_valid,
    input wire [4:0] init_rd,
    input wire [4:0] init_wb,
    input wire [4:0] init_snp,
    input wire ret_valid,
    input wire [2:0] ret_rd,
    input wire [2:0] ret_wb,
    input wire [2:0] ret_snp,
    input wire rd_freed,
    input wire wb_freed,
    input wire snp_freed,

    // link transmit port
    output reg tx_valid,
    input wire tx_ready,
    output reg [255:0] tx_flit,

    output wire port_up,
    output reg err_valid,
    output reg [3:0] err_code
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = 3;
  localparam CLASSES = 5;
  localparam CREDITED = 3;
  localparam CL_RD = 0;
  localparam CL_WB = 1;
  localparam CL_SNP = 2;
  localparam CL_RSP = 3;
  localparam CL_DAT = 4;
  localparam REQ_DEPTH = 4;
  localparam REQ_ADDR_W = 2;
  localparam SOURCES = 3;
  localparam RSP_DEPTH = 4;
  localparam RSP_ADDR_W = 2;
  localparam DAT_DEPTH = 2;
  localparam DAT_ADDR_W = 1;
  localparam DAT_W = AEG_DATA_W + AEG_MSG_W;
  localparam DATA_FLITS_W = 3;
  localparam [AEG_CRD_W-1:0] RET_MAX = 5'd7;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_UP = 2'd2;

  reg [1:0] state_q;
  reg init_owed_q;
  reg [AEG_CRD_W-1:0] credit_q[0:CREDITED-1];
  reg [AEG_CRD_W-1:0] grant_q[0:CREDITED-1];
  reg [AEG_CRD_W-1:0] pending_q[0:CREDITED-1];
  reg [CLASSES-1:0] rotate_q;
  reg [DATA_FLITS_W-1:0] data_left_q;
  reg data_half_q;

  // staging queues
  wire [REQ_ADDR_W:0] rd_count;
  wire [REQ_ADDR_W:0] wb_count;
  wire [REQ_ADDR_W:0] snp_count;
  wire [RSP_ADDR_W:0] rsp_count;
  wire [DAT_ADDR_W:0] dat_count;
  wire [3*AEG_MSG_W-1:0] rd_heads;
  wire [3*AEG_MSG_W-1:0] wb_heads;
  wire [3*AEG_MSG_W-1:0] snp_heads;
  wire [3*AEG_MSG_W-1:0] rsp_heads;
  wire [3*DAT_W-1:0] dat_heads;
  reg [1:0] take[0:CLASSES-1];
  wire dat_pop;

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (REQ_DEPTH),
      .ADDR_W(REQ_ADDR_W),
      .PUSHES(1)
  ) u_rd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rd_push),
      .push_data(req_msg),
      .pop_count(take[CL_RD]),
      .count(rd_count),
      .head_data(rd_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (REQ_DEPTH),
      .ADDR_W(REQ_ADDR_W),
      .PUSHES(1)
  ) u_wb_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(wb_push),
      .push_data(req_msg),
      .pop_count(take[CL_WB]),
      .count(wb_count),
      .head_data(wb_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (REQ_DEPTH),
      .ADDR_W(REQ_ADDR_W),
      .PUSHES(1)
  ) u_snp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(snp_push),
      .push_data(snp_msg),
      .pop_count(take[CL_SNP]),
      .count(snp_count),
      .head_data(snp_heads)
  );

  // one response and one data message per cycle, round robin over the sources
  wire rsp_ready = rsp_count != RSP_DEPTH[RSP_ADDR_W:0];
  wire dat_ready = dat_count != DAT_DEPTH[DAT_ADDR_W:0];
  wire rsp_any;
  wire dat_any;
  wire [SOURCES-1:0] rsp_hot;
  wire [SOURCES-1:0] dat_hot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] rsp_index;
  wire [1:0] dat_index;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(SOURCES),
      .W(2)
  ) u_rsp_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_offer),
      .advance(rsp_ready),
      .any(rsp_any),
      .idx(rsp_index),
      .onehot(rsp_hot)
  );

  aeg_rr_pick #(
      .N(SOURCES),
      .W(2)
  ) u_dat_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(dat_offer),
      .advance(dat_ready),
      .any(dat_any),
      .idx(dat_index),
      .onehot(dat_hot)
  );

  assign rsp_grant = rsp_hot & {SOURCES{rsp_ready}};
  assign dat_grant = dat_hot & {SOURCES{dat_ready}};

  reg [AEG_MSG_W-1:0] rsp_pick_msg;
  reg [DAT_W-1:0] dat_pick_entry;
  integer u;

  always @(*) begin
    rsp_pick_msg   = {AEG_MSG_W{1'b0}};
    dat_pick_entry = {DAT_W{1'b0}};
    for (u = 0; u < SOURCES; u = u + 1) begin
      rsp_pick_msg = rsp_pick_msg | (rsp_msg[u*AEG_MSG_W+:AEG_MSG_W] & {AEG_MSG_W{rsp_hot[u]}});
      dat_pick_entry = dat_pick_entry |
          ({dat_data[u*AEG_DATA_W+:AEG_DATA_W], dat_msg[u*AEG_MSG_W+:AEG_MSG_W]} &
           {DAT_W{dat_hot[u]}});
    end
  end

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (RSP_DEPTH),
      .ADDR_W(RSP_ADDR_W),
      .PUSHES(1)
  ) u_rsp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rsp_any && rsp_ready),
      .push_data(rsp_pick_msg),
      .pop_count(take[CL_RSP]),
      .count(rsp_count),
      .head_data(rsp_heads)
  );

  // data messages leave the queue after their second data flit
  aeg_lnk_fifo #(
      .WIDTH (DAT_W),
      .DEPTH (DAT_DEPTH),
      .ADDR_W(DAT_ADDR_W),
      .PUSHES(1)
  ) u_dat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(dat_any && dat_ready),
      .push_data(dat_pick_entry),
      .pop_count({1'b0, dat_pop}),
      .count(dat_count),
      .head_data(dat_heads)
  );

  assign rd_ready  = rd_count < REQ_DEPTH[REQ_ADDR_W:0];
  assign wb_ready  = wb_count < REQ_DEPTH[REQ_ADDR_W:0];
  assign snp_ready = snp_count < REQ_DEPTH[REQ_ADDR_W:0];

  // messages ready per class, from registers
  // a credit taken in one cycle reaches credit_q in the next, so the counter update never
  // waits for the choice. the choice reads credit_low_q, the credit left after this cycle's
  // take up to three, which is registered beside the counter.
  reg [AEG_CRD_W-1:0] credit_free[0:CREDITED-1];
  reg [1:0] credit_low_q[0:CREDITED-1];
  reg [1:0] avail[0:CLASSES-1];
  reg [1:0] take_q[0:CREDITED-1];
  integer i;

  function automatic [1:0] min3;
    input [AEG_CRD_W-1:0] count;
    input [AEG_CRD_W-1:0] limit;
    reg [AEG_CRD_W-1:0] low;
    begin
      low  = (count < limit) ? count : limit;
      min3 = (low > 5'd3) ? 2'd3 : low[1:0];
    end
  endfunction

  always @(*) begin
    for (i = 0; i < CREDITED; i = i + 1) begin
      credit_free[i] = credit_q[i] - {3'd0, take_q[i]};
    end
    avail[CL_RD]  = min3({2'd0, rd_count}, {3'd0, credit_low_q[CL_RD]});
    avail[CL_WB]  = min3({2'd0, wb_count}, {3'd0, credit_low_q[CL_WB]});
    avail[CL_SNP] = min3({2'd0, snp_count}, {3'd0, credit_low_q[CL_SNP]});
    avail[CL_RSP] = min3({2'd0, rsp_count}, 5'd3);
    avail[CL_DAT] = min3({3'd0, dat_count}, 5'd3);
  end

  // flit choice
  wire out_free;
  wire in_data = data_left_q != {DATA_FLITS_W{1'b0}};
  wire send_init = out_free && init_owed_q && !in_data;
  wire send_data = out_free && in_data;
  wire header_slot = out_free && (state_q == ST_UP) && !init_owed_q && !in_data && !init_valid;

  // slot allocation in rotating class order, all positions in parallel
  // position k of the rotated order is class (r + k) mod 5 when bit r of rotate_q is set
  reg [1:0] rot_avail[0:CLASSES-1];
  reg [1:0] rot_used[0:CLASSES-1];
  reg [1:0] rot_take[0:CLASSES-1];
  reg [1:0] start[0:CLASSES-1];
  reg [2:0] used_sum;
  reg [1:0] used;
  integer r;
  integer k;

  always @(*) begin
    for (k = 0; k < CLASSES; k = k + 1) begin
      rot_avail[k] = 2'd0;
      for (r = 0; r < CLASSES; r = r + 1) begin
        rot_avail[k] = rot_avail[k] | (avail[(r+k)%CLASSES] & {2{rotate_q[r]}});
      end
    end
    rot_used[0] = 2'd0;
    for (k = 1; k < CLASSES; k = k + 1) begin
      used_sum = {1'b0, rot_used[k-1]} + {1'b0, rot_avail[k-1]};
      rot_used[k] = used_sum[2] ? 2'd3 : used_sum[1:0];
    end
    for (k = 0; k < CLASSES; k = k + 1) begin
      rot_take[k] = (rot_avail[k] < 2'd3 - rot_used[k]) ? rot_avail[k] : 2'd3 - rot_used[k];
      if (!header_slot) begin
        rot_take[k] = 2'd0;
      end
    end
    for (k = 0; k < CLASSES; k = k + 1) begin
      take[k]  = 2'd0;
      start[k] = 2'd0;
      for (r = 0; r < CLASSES; r = r + 1) begin
        take[k]  = take[k] | (rot_take[(k+CLASSES-r)%CLASSES] & {2{rotate_q[r]}});
        start[k] = start[k] | (rot_used[(k+CLASSES-r)%CLASSES] & {2{rotate_q[r]}});
      end
    end
    used_sum = {1'b0, rot_used[CLASSES-1]} + {1'b0, rot_take[CLASSES-1]};
    used = used_sum[1:0];
  end

  reg [AEG_MSG_W-1:0] head_msg[0:CLASSES*SLOTS-1];
  reg [AEG_MSG_W-1:0] slot_msg[0:SLOTS-1];
  integer c;
  integer j;
  integer s;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      head_msg[CL_RD*SLOTS+j]  = rd_heads[j*AEG_MSG_W+:AEG_MSG_W];
      head_msg[CL_WB*SLOTS+j]  = wb_heads[j*AEG_MSG_W+:AEG_MSG_W];
      head_msg[CL_SNP*SLOTS+j] = snp_heads[j*AEG_MSG_W+:AEG_MSG_W];
      head_msg[CL_RSP*SLOTS+j] = rsp_heads[j*AEG_MSG_W+:AEG_MSG_W];
      head_msg[CL_DAT*SLOTS+j] = dat_heads[j*DAT_W+:AEG_MSG_W];
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_msg[s] = {AEG_MSG_W{1'b0}};
      for (c = 0; c < CLASSES; c = c + 1) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          if ((j < take[c]) && ({1'b0, start[c]} + j[2:0] == s[2:0])) begin
            slot_msg[s] = slot_msg[s] | head_msg[c*SLOTS+j];
          end
        end
      end
    end
  end

  // credit returns carried by a header
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_ready[0:CREDITED-1];
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_send[0:CREDITED-1];
  reg any_pending;

  always @(*) begin
    any_pending = 1'b0;
    for (i = 0; i < CREDITED; i = i + 1) begin
      ret_ready[i] = (pending_q[i] > RET_MAX) ? RET_MAX[AEG_FLIT_CRD_RET_W-1:0] :
          pending_q[i][AEG_FLIT_CRD_RET_W-1:0];
      any_pending = any_pending || (pending_q[i] != {AEG_CRD_W{1'b0}});
    end
  end

  wire send_header = header_slot && ((used != 2'd0) || any_pending);

  always @(*) begin
    for (i = 0; i < CREDITED; i = i + 1) begin
      ret_send[i] = send_header ? ret_ready[i] : {AEG_FLIT_CRD_RET_W{1'b0}};
    end
  end

  wire [AEG_FLIT_W-1:0] header_flit = {
    5'd0,
    ret_send[CL_SNP],
    ret_send[CL_WB],
    ret_send[CL_RD],
    slot_msg[2],
    slot_msg[1],
    slot_msg[0],
    AEG_FLIT_HDR
  };

  wire [AEG_FLIT_W-1:0] init_flit = {
    {(AEG_FLIT_W - AEG_FLIT_INIT_SOC_LSB - AEG_SOCK_W) {1'b0}},
    socket_id,
    AEG_CRD_SNP[AEG_CRD_W-1:0],
    AEG_CRD_WB[AEG_CRD_W-1:0],
    AEG_CRD_RD[AEG_CRD_W-1:0],
    AEG_FLIT_INIT
  };

  wire [AEG_FLIT_W-1:0] data_flit = data_half_q ?
      dat_heads[AEG_MSG_W+AEG_HALF_W+:AEG_HALF_W] : dat_heads[AEG_MSG_W+:AEG_HALF_W];

  assign dat_pop = send_data && data_half_q;

  // output register and skid, so the late tx_ready steers only these two registers
  reg skid_valid_q;
  reg [AEG_FLIT_W-1:0] skid_flit_q;
  reg [AEG_FLIT_W-1:0] next_flit;
  wire send = send_init || send_data || send_header;
  wire out_open = !tx_valid || tx_ready;

  assign out_free = !skid_valid_q;

  always @(*) begin
    if (send_init) begin
      next_flit = init_flit;
    end else if (send_data) begin
      next_flit = data_flit;
    end else begin
      next_flit = header_flit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_open) begin
      tx_valid <= skid_valid_q || send;
      skid_valid_q <= 1'b0;
    end else if (send) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_open && skid_valid_q) begin
      tx_flit <= skid_flit_q;
    end else if (out_open && send) begin
      tx_flit <= next_flit;
    end
    if (!out_open && send) begin
      skid_flit_q <= next_flit;
    end
  end

  // credits, returns and checks
  reg [AEG_CRD_W:0] credit_sum[0:CREDITED-1];
  reg [AEG_CRD_W-1:0] credit_next[0:CREDITED-1];
  reg [1:0] credit_low_next[0:CREDITED-1];
  reg [AEG_CRD_W-1:0] pending_next[0:CREDITED-1];
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_in[0:CREDITED-1];
  reg [CREDITED-1:0] freed;

  // a freed slot is counted one cycle late, because the pops follow the
  // late readies of the home and the snoop responder. one freed in the cycle
  // that restarts the port is dropped, as the count is cleared then.
  reg [CREDITED-1:0] freed_q;
  wire restart = init_valid && (state_q == ST_UP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= {CREDITED{1'b0}};
    end else begin
      freed_q <= restart ? {CREDITED{1'b0}} : {snp_freed, wb_freed, rd_freed};
    end
  end

  always @(*) begin
    ret_in[CL_RD] = ret_rd;
    ret_in[CL_WB] = ret_wb;
    ret_in[CL_SNP] = ret_snp;
    freed = freed_q;
    err_valid = 1'b0;
    err_code = AEG_ERR_CREDIT[AEG_ERR_W-1:0];
    for (i = 0; i < CREDITED; i = i + 1) begin
      credit_sum[i] = {1'b0, credit_free[i]} + (ret_valid ? {3'd0, ret_in[i]} : 6'd0);
      credit_next[i] = credit_sum[i][AEG_CRD_W-1:0];
      if (credit_sum[i] > {1'b0, grant_q[i]}) begin
        err_valid = 1'b1;
        credit_next[i] = credit_free[i];
      end
      pending_next[i] = pending_q[i] - {2'd0, ret_send[i]} + {4'd0, freed[i]};
    end
    if (init_valid) begin
      credit_next[CL_RD]  = init_rd;
      credit_next[CL_WB]  = init_wb;
      credit_next[CL_SNP] = init_snp;
      if (state_q == ST_UP) begin
        for (i = 0; i < CREDITED; i = i + 1) begin
          pending_next[i] = {AEG_CRD_W{1'b0}};
        end
      end
    end
    for (i = 0; i < CREDITED; i = i + 1) begin
      credit_low_next[i] = min3(credit_next[i] - {3'd0, take[i]}, 5'd3);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CREDITED; i = i + 1) begin
        credit_q[i]  <= {AEG_CRD_W{1'b0}};
        credit_low_q[i] <= 2'd0;
        take_q[i]    <= 2'd0;
        grant_q[i]   <= {AEG_CRD_W{1'b0}};
        pending_q[i] <= {AEG_CRD_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CREDITED; i = i + 1) begin
        credit_q[i]  <= credit_next[i];
        credit_low_q[i] <= credit_low_next[i];
        take_q[i]    <= take[i];
        pending_q[i] <= pending_next[i];
      end
      if (init_valid) begin
        grant_q[CL_RD]  <= init_rd;
        grant_q[CL_WB]  <= init_wb;
        grant_q[CL_SNP] <= init_snp;
      end
    end
  end

  // port state and initialization
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      init_owed_q <= 1'b0;
    end else begin
      if (send_init) begin
        init_owed_q <= 1'b0;
      end
      case (state_q)
        ST_IDLE: begin
          if (init_valid) begin
            state_q <= ST_UP;
            init_owed_q <= 1'b1;
          end else if (rfa_init_done && peer_member) begin
            state_q <= ST_WAIT;
            init_owed_q <= 1'b1;
          end
        end
        ST_WAIT: begin
          if (init_valid) begin
            state_q <= ST_UP;
          end
        end
        default: begin
          if (init_valid) begin
            init_owed_q <= 1'b1;
          end
        end
      endcase
    end
  end

  assign port_up = state_q == ST_UP;

  // header rotation and data flits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= {{(CLASSES - 1) {1'b0}}, 1'b1};
      data_left_q <= {DATA_FLITS_W{1'b0}};
      data_half_q <= 1'b0;
    end else begin
      if (send_header && (used != 2'd0)) begin
        rotate_q <= {rotate_q[CLASSES-2:0], rotate_q[CLASSES-1]};
      end
      if (send_header) begin
        data_left_q <= {take[CL_DAT], 1'b0};
        data_half_q <= 1'b0;
      end else if (send_data) begin
        data_left_q <= data_left_q - 3'd1;
        data_half_q <= !data_half_q;
      end
    end
  end

endmodule
