module aeg_snp (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // the responder answers for whichever socket it sits in
    input wire [1:0] socket_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire rfa_init_done,

    // snoop queue heads, one per home socket
    input  wire [  3:0] lnk_snp_valid,
    output wire [  3:0] snp_in_ready,
    input  wire [319:0] lnk_snp_msg,

    // filter ops
    output wire snp_op_valid,
    input wire rfa_snp_op_ready,
    output wire [66:0] snp_op,

    // filter results
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    /* verilator lint_off UNUSEDSIGNAL */
    // snoop tracker numbers fit the low bits of the shared id field
    input wire [6:0] rfa_res_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire rfa_res_line_pres,
    input wire rfa_res_region_pres,

    // llc snoops
    output wire llc_snp_valid,
    input wire llc_snp_ready,
    output wire [1:0] llc_snp_opc,
    output wire [41:0] llc_snp_addr,
    output wire [8:0] llc_snp_tag,

    // llc snoop responses
    input wire llc_snp_rsp_valid,
    output wire llc_snp_rsp_ready,
    input wire [8:0] llc_snp_rsp_tag,
    input wire [1:0] llc_snp_rsp_state,
    input wire [511:0] llc_snp_rsp_data,

    // responses to the home
    output wire snp_rsp_valid,
    input wire lnk_snp_rsp_ready,
    output wire [79:0] snp_rsp_msg,
    output wire [1:0] snp_rsp_dst,
    output wire [511:0] snp_rsp_data,

    // writeback tracker search
    output wire snp_wbq_valid,
    input wire rqt_wbq_ready,
    output wire [41:0] snp_wbq_addr,
    output wire [5:0] snp_wbq_id,
    input wire rqt_wbq_valid,
    input wire [5:0] rqt_wbq_id,
    input wire rqt_wbq_hit,
    input wire [511:0] rqt_wbq_data,

    // back-invalidations
    input wire biv_binv_valid,
    output wire snp_binv_ready,
    input wire [41:0] biv_binv_addr,
    input wire [8:0] biv_binv_tag,
    output wire snp_biv_valid,
    output wire [8:0] snp_biv_tag,
    output wire [1:0] snp_biv_state,
    output wire [511:0] snp_biv_data
);

  // shared definitions, each unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // tracker states
  localparam TRK_STATE_W = 3;
  localparam [2:0] TRK_FREE = 3'd0;
  localparam [2:0] TRK_LOOKUP = 3'd1;
  localparam [2:0] TRK_LLC_WAIT = 3'd2;
  localparam [2:0] TRK_LLC = 3'd3;
  localparam [2:0] TRK_WBQ_WAIT = 3'd4;
  localparam [2:0] TRK_WBQ = 3'd5;
  localparam [2:0] TRK_RSP = 3'd6;

  // llc tag: bit 8 marks a back-invalidation
  localparam TAG_BINV = 8;
  localparam TAG_PAD_W = AEG_LLC_TAG_W - 1 - AEG_SNP_W;

  localparam QCNT_W = AEG_SNP_W + 1;

  // smallest register file macro holds 64 rows
  localparam LINE_BUF_ROWS = 64;
  localparam ROWS = 1 << AEG_SNP_W;

  // tracker records
  reg [TRK_STATE_W-1:0] trk_state_q[0:AEG_SNP_N-1];
  reg [AEG_LINE_W-1:0] trk_addr_q[0:AEG_SNP_N-1];
  reg [AEG_HOM_W-1:0] trk_hid_q[0:AEG_SNP_N-1];
  reg [AEG_SOCK_W-1:0] trk_soc_q[0:AEG_SNP_N-1];
  reg [AEG_SOCK_W-1:0] trk_home_q[0:AEG_SNP_N-1];
  reg trk_inv_q[0:AEG_SNP_N-1];
  reg [1:0] trk_found_q[0:AEG_SNP_N-1];
  reg trk_rpres_q[0:AEG_SNP_N-1];

  // tracker records padded to a power of two, so no index passes the end
  wire [ROWS*AEG_LINE_W-1:0] addr_rows;
  wire [ROWS*AEG_HOM_W-1:0] hid_rows;
  wire [ROWS*AEG_SOCK_W-1:0] soc_rows;
  wire [ROWS*AEG_SOCK_W-1:0] home_rows;
  wire [ROWS-1:0] inv_rows;
  wire [ROWS*2-1:0] found_rows;
  wire [ROWS-1:0] rpres_rows;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      if (r < AEG_SNP_N) begin : g_used
        assign addr_rows[r*AEG_LINE_W+:AEG_LINE_W] = trk_addr_q[r];
        assign hid_rows[r*AEG_HOM_W+:AEG_HOM_W] = trk_hid_q[r];
        assign soc_rows[r*AEG_SOCK_W+:AEG_SOCK_W] = trk_soc_q[r];
        assign home_rows[r*AEG_SOCK_W+:AEG_SOCK_W] = trk_home_q[r];
        assign inv_rows[r] = trk_inv_q[r];
        assign found_rows[r*2+:2] = trk_found_q[r];
        assign rpres_rows[r] = trk_rpres_q[r];
      end else begin : g_pad
        assign addr_rows[r*AEG_LINE_W+:AEG_LINE_W] = {AEG_LINE_W{1'b0}};
        assign hid_rows[r*AEG_HOM_W+:AEG_HOM_W] = {AEG_HOM_W{1'b0}};
        assign soc_rows[r*AEG_SOCK_W+:AEG_SOCK_W] = {AEG_SOCK_W{1'b0}};
        assign home_rows[r*AEG_SOCK_W+:AEG_SOCK_W] = {AEG_SOCK_W{1'b0}};
        assign inv_rows[r] = 1'b0;
        assign found_rows[r*2+:2] = 2'd0;
        assign rpres_rows[r] = 1'b0;
      end
    end
  endgenerate

  reg [AEG_SNP_N-1:0] trk_free;
  reg [AEG_SNP_N-1:0] trk_wbq_wait;
  always @(*) begin : b_trk_flags
    integer i;
    for (i = 0; i < AEG_SNP_N; i = i + 1) begin
      trk_free[i] = (trk_state_q[i] == TRK_FREE);
      trk_wbq_wait[i] = (trk_state_q[i] == TRK_WBQ_WAIT);
    end
  end

  // free tracker pick, registered
  // the pick for the next cycle leaves out the tracker that an accept in this cycle takes, so
  // the accept only selects between two picks made from registers. a tracker freed in this
  // cycle can be picked one cycle later.
  localparam N = AEG_SNP_N;
  localparam ID_W = AEG_SNP_W;

  `include "aeg_onehot.vh"

  reg alloc_any_q;
  reg [AEG_SNP_N-1:0] alloc_hot_q;
  reg [AEG_SNP_W-1:0] alloc_id_q;
  wire accept;

  wire [AEG_SNP_N-1:0] free_rest = trk_free & ~alloc_hot_q;
  wire [AEG_SNP_N-1:0] pick_all = lowest(trk_free);
  wire [AEG_SNP_N-1:0] pick_rest = lowest(free_rest);
  wire [AEG_SNP_W-1:0] pick_all_id = encode(pick_all);
  wire [AEG_SNP_W-1:0] pick_rest_id = encode(pick_rest);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_any_q <= 1'b0;
      alloc_hot_q <= {AEG_SNP_N{1'b0}};
      alloc_id_q <= {AEG_SNP_W{1'b0}};
    end else if (accept) begin
      alloc_any_q <= |free_rest;
      alloc_hot_q <= pick_rest;
      alloc_id_q <= pick_rest_id;
    end else begin
      alloc_any_q <= |trk_free;
      alloc_hot_q <= pick_all;
      alloc_id_q <= pick_all_id;
    end
  end

  // home round robin
  wire home_found;
  wire [AEG_SOCK_W-1:0] home_sel;
  wire [AEG_SOCKS-1:0] home_grant;

  wire accept_en = rfa_init_done & alloc_any_q;
  assign accept = accept_en & home_found;

  aeg_rr_pick #(
      .N(AEG_SOCKS),
      .W(AEG_SOCK_W)
  ) u_home_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(lnk_snp_valid),
      .advance(accept_en),
      .any(home_found),
      .idx(home_sel),
      .onehot(home_grant)
  );
  /* verilator lint_off UNUSEDSIGNAL */
  // only opc, addr, hid and soc of a snoop message are used
  reg [AEG_MSG_W-1:0] in_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin : b_in_msg
    integer i;
    in_msg = {AEG_MSG_W{1'b0}};
    for (i = 0; i < AEG_SOCKS; i = i + 1) begin
      if (home_sel == i[AEG_SOCK_W-1:0]) begin
        in_msg = lnk_snp_msg[i*AEG_MSG_W+:AEG_MSG_W];
      end
    end
  end

  assign snp_in_ready = {AEG_SOCKS{accept_en}} & home_grant;

  // op issue queue
  wire op_q_valid;
  wire [AEG_SNP_W-1:0] op_q_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire [QCNT_W-1:0] op_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg op_valid_q;
  reg [AEG_OP_W-1:0] op_q;
  wire op_load = op_q_valid & (~op_valid_q | rfa_snp_op_ready);

  aeg_snp_idq #(
      .DEPTH (AEG_SNP_N),
      .ADDR_W(AEG_SNP_W),
      .ID_W  (AEG_SNP_W)
  ) u_op_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(accept),
      .push_id(alloc_id_q),
      .pop(op_load),
      .head_valid(op_q_valid),
      .head_id(op_q_id),
      .count(op_q_count)
  );

  reg [AEG_OP_W-1:0] op_next;
  always @(*) begin
    op_next = {AEG_OP_W{1'b0}};
    op_next[AEG_OP_TYPE_LSB+:AEG_OPT_W] = inv_rows[op_q_id] ? AEG_OP_SNP_INV : AEG_OP_SNP_SHARED;
    op_next[AEG_OP_ADDR_LSB+:AEG_LINE_W] = addr_rows[op_q_id*AEG_LINE_W+:AEG_LINE_W];
    op_next[AEG_OP_ID_LSB+:AEG_RQT_W] = {{(AEG_RQT_W - AEG_SNP_W) {1'b0}}, op_q_id};
    op_next[AEG_OP_SOC_LSB+:AEG_SOCK_W] = soc_rows[op_q_id*AEG_SOCK_W+:AEG_SOCK_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (op_load) begin
      op_valid_q <= 1'b1;
    end else if (rfa_snp_op_ready) begin
      op_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_load) begin
      op_q <= op_next;
    end
  end

  assign snp_op_valid = op_valid_q;
  assign snp_op = op_q;

  // lookup results
  wire res_snoop = rfa_res_valid &
      ((rfa_res_type == AEG_OP_SNP_SHARED) | (rfa_res_type == AEG_OP_SNP_INV));
  wire [AEG_SNP_W-1:0] res_id = rfa_res_id[AEG_SNP_W-1:0];
  wire res_to_llc = res_snoop & rfa_res_line_pres;
  wire res_no_llc = res_snoop & ~rfa_res_line_pres;

  // llc snoop queue
  wire llc_q_valid;
  wire [AEG_SNP_W-1:0] llc_q_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire [QCNT_W-1:0] llc_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg llc_valid_q;
  reg [1:0] llc_opc_q;
  reg [AEG_LINE_W-1:0] llc_addr_q;
  reg [AEG_LLC_TAG_W-1:0] llc_tag_q;
  reg prefer_binv_q;

  // llc port shared with back-invalidation, alternating when both wait
  wire llc_load_en = rfa_init_done & (~llc_valid_q | llc_snp_ready);
  wire grant_binv = biv_binv_valid & (~llc_q_valid | prefer_binv_q);
  wire grant_snoop = llc_q_valid & ~grant_binv;
  wire llc_load_binv = llc_load_en & grant_binv;
  wire llc_load_snoop = llc_load_en & grant_snoop;

  aeg_snp_idq #(
      .DEPTH (AEG_SNP_N),
      .ADDR_W(AEG_SNP_W),
      .ID_W  (AEG_SNP_W)
  ) u_llc_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(res_to_llc),
      .push_id(res_id),
      .pop(llc_load_snoop),
      .head_valid(llc_q_valid),
      .head_id(llc_q_id),
      .count(llc_q_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llc_valid_q   <= 1'b0;
      prefer_binv_q <= 1'b0;
    end else begin
      if (llc_load_binv | llc_load_snoop) begin
        llc_valid_q   <= 1'b1;
        prefer_binv_q <= llc_load_snoop;
      end else if (llc_snp_ready) begin
        llc_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (llc_load_binv) begin
      llc_opc_q  <= AEG_LLC_BACK_INV;
      llc_addr_q <= biv_binv_addr;
      llc_tag_q  <= biv_binv_tag;
    end else if (llc_load_snoop) begin
      llc_opc_q  <= inv_rows[llc_q_id] ? AEG_LLC_SNP_INV : AEG_LLC_SNP_SHARED;
      llc_addr_q <= addr_rows[llc_q_id*AEG_LINE_W+:AEG_LINE_W];
      llc_tag_q  <= {1'b0, {TAG_PAD_W{1'b0}}, llc_q_id};
    end
  end

  assign snp_binv_ready = llc_load_binv;
  assign llc_snp_valid = llc_valid_q;
  assign llc_snp_opc = llc_opc_q;
  assign llc_snp_addr = llc_addr_q;
  assign llc_snp_tag = llc_tag_q;

  // writeback search port: a parked search first, then the lookup result,
  // then an llc response
  reg wbq_park_valid_q;
  reg [AEG_SNP_W-1:0] wbq_park_id_q;
  reg [AEG_LINE_W-1:0] wbq_park_addr_q;

  // lowest waiting tracker, one-hot so the address is an and-or of the records
  wire wbq_park_any = |trk_wbq_wait;
  wire [AEG_SNP_N-1:0] wbq_park_hot = lowest(trk_wbq_wait);
  wire [AEG_SNP_W-1:0] wbq_park_pick = encode(wbq_park_hot);
  reg [AEG_LINE_W-1:0] wbq_park_pick_addr;
  always @(*) begin : b_park_addr
    integer i;
    wbq_park_pick_addr = {AEG_LINE_W{1'b0}};
    for (i = 0; i < AEG_SNP_N; i = i + 1) begin
      wbq_park_pick_addr = wbq_park_pick_addr | (trk_addr_q[i] & {AEG_LINE_W{wbq_park_hot[i]}});
    end
  end

  wire wbq_port_free = rqt_wbq_ready & ~wbq_park_valid_q;
  wire res_search = res_no_llc & wbq_port_free;
  wire res_park = res_no_llc & ~wbq_port_free;
  wire wbq_park_fire = wbq_park_valid_q & rqt_wbq_ready;

  // llc responses are registered before use. binv and snoop answers take the
  // same stage, so the order of answers for one line is kept.
  reg rsp_valid_q;
  reg rsp_binv_q;
  reg [AEG_LLC_TAG_W-1:0] rsp_tag_q;
  reg [1:0] rsp_state_q;
  reg [AEG_DATA_W-1:0] rsp_data_q;
  reg [AEG_LINE_W-1:0] rsp_addr_q;

  wire [AEG_SNP_W-1:0] rsp_id = rsp_tag_q[AEG_SNP_W-1:0];
  wire rsp_dirty = (rsp_state_q == AEG_ST_M);
  wire wbq_hit_write = rqt_wbq_valid & rqt_wbq_hit;

  // a dirty llc response and a search hit would both write the line buffer
  wire rsp_snoop_ok = wbq_port_free & ~res_no_llc & ~(rsp_dirty & wbq_hit_write);
  wire rsp_take = rsp_valid_q & (rsp_binv_q | rsp_snoop_ok);
  wire rsp_snoop = rsp_valid_q & ~rsp_binv_q & rsp_snoop_ok;
  assign llc_snp_rsp_ready = rfa_init_done & (~rsp_valid_q | rsp_take);
  wire rsp_accept = llc_snp_rsp_valid & llc_snp_rsp_ready;
  wire [AEG_SNP_W-1:0] in_rsp_id = llc_snp_rsp_tag[AEG_SNP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_binv_q  <= 1'b0;
      rsp_tag_q   <= {AEG_LLC_TAG_W{1'b0}};
      rsp_state_q <= AEG_ST_I;
    end else if (rsp_accept) begin
      rsp_valid_q <= 1'b1;
      rsp_binv_q  <= llc_snp_rsp_tag[TAG_BINV];
      rsp_tag_q   <= llc_snp_rsp_tag;
      rsp_state_q <= llc_snp_rsp_state;
    end else if (rsp_take) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_accept) begin
      rsp_data_q <= llc_snp_rsp_data;
      rsp_addr_q <= addr_rows[in_rsp_id*AEG_LINE_W+:AEG_LINE_W];
    end
  end

  assign snp_biv_valid = rsp_valid_q & rsp_binv_q;
  assign snp_biv_tag   = rsp_tag_q;
  assign snp_biv_state = rsp_state_q;
  assign snp_biv_data  = rsp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbq_park_valid_q <= 1'b0;
    end else if (wbq_park_fire) begin
      wbq_park_valid_q <= 1'b0;
    end else if (!wbq_park_valid_q && wbq_park_any) begin
      wbq_park_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!wbq_park_valid_q) begin
      wbq_park_id_q   <= wbq_park_pick;
      wbq_park_addr_q <= wbq_park_pick_addr;
    end
  end

  reg [ AEG_SNP_W-1:0] wbq_id;
  reg [AEG_LINE_W-1:0] wbq_addr;
  always @(*) begin
    if (wbq_park_valid_q) begin
      wbq_id   = wbq_park_id_q;
      wbq_addr = wbq_park_addr_q;
    end else if (res_no_llc) begin
      wbq_id   = res_id;
      wbq_addr = addr_rows[res_id*AEG_LINE_W+:AEG_LINE_W];
    end else begin
      wbq_id   = rsp_id;
      wbq_addr = rsp_addr_q;
    end
  end

  assign snp_wbq_valid = wbq_park_valid_q | res_search | rsp_snoop;
  assign snp_wbq_id = wbq_id;
  assign snp_wbq_addr = wbq_addr;

  // line buffer for dirty data
  wire line_write = (rsp_snoop & rsp_dirty) | wbq_hit_write;
  wire [AEG_SNP_W-1:0] line_waddr = wbq_hit_write ? rqt_wbq_id : rsp_id;
  wire [AEG_DATA_W-1:0] line_wdata = wbq_hit_write ? rqt_wbq_data : rsp_data_q;
  wire line_read;
  wire [AEG_SNP_W-1:0] line_raddr;

  aeg_rf_1r1w_512 #(
      .ROWS  (LINE_BUF_ROWS),
      .ADDR_W(AEG_SNP_W)
  ) u_line_buf (
      .clk  (clk),
      .read (line_read),
      .raddr(line_raddr),
      .rdata(snp_rsp_data),
      .write(line_write),
      .waddr(line_waddr),
      .whalf(2'b11),
      .wdata(line_wdata)
  );

  // response queue
  wire rsp_q_valid;
  wire [AEG_SNP_W-1:0] rsp_q_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire [QCNT_W-1:0] rsp_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_push;

  aeg_snp_idq #(
      .DEPTH (AEG_SNP_N),
      .ADDR_W(AEG_SNP_W),
      .ID_W  (AEG_SNP_W)
  ) u_rsp_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(rqt_wbq_valid),
      .push_id(rqt_wbq_id),
      .pop(out_push),
      .head_valid(rsp_q_valid),
      .head_id(rsp_q_id),
      .count(rsp_q_count)
  );

  // response skid
  // two slots taken in turn, so the late lnk_snp_rsp_ready moves only the
  // read slot, the count, the release register and the line buffer read of
  // the next head, and the queue sees a ready from registers
  reg [1:0] out_count_q;
  reg out_wr_q;
  reg out_rd_q;
  reg [1:0] out_dirty_q;
  reg [AEG_SNP_W-1:0] out_slot_id_q[0:1];
  reg [AEG_MSG_W-1:0] out_msg_q[0:1];
  reg [AEG_SOCK_W-1:0] out_dst_q[0:1];
  reg free_valid_q;
  reg [AEG_SNP_W-1:0] free_id_q;

  wire out_valid = out_count_q != 2'd0;
  wire out_full = out_count_q[1];
  wire out_fire = out_valid & lnk_snp_rsp_ready;
  wire [AEG_SNP_W-1:0] out_id = out_slot_id_q[out_rd_q];
  assign out_push = rsp_q_valid & ~out_full;

  // the head keeps the line buffer output, so the next head is read only as
  // the current one leaves
  wire out_dirty = (found_rows[rsp_q_id*2+:2] == AEG_ST_M);
  wire next_dirty = out_full ? out_dirty_q[~out_rd_q] : out_push & out_dirty;
  assign line_read  = out_valid ? lnk_snp_rsp_ready & next_dirty : out_push & out_dirty;
  assign line_raddr = out_full ? out_slot_id_q[~out_rd_q] : rsp_q_id;

  reg [AEG_MSG_W-1:0] out_msg_next;
  always @(*) begin
    out_msg_next = {AEG_MSG_W{1'b0}};
    out_msg_next[AEG_MSG_VLD] = 1'b1;
    out_msg_next[AEG_MSG_OPC_LSB+:AEG_OPC_W] = out_dirty ? AEG_MSG_SNP_DATA : AEG_MSG_SNP_RSP;
    out_msg_next[AEG_MSG_ADDR_LSB+:AEG_LINE_W] = addr_rows[rsp_q_id*AEG_LINE_W+:AEG_LINE_W];
    out_msg_next[AEG_MSG_HID_LSB+:AEG_HOM_W] = hid_rows[rsp_q_id*AEG_HOM_W+:AEG_HOM_W];
    out_msg_next[AEG_MSG_ST_LSB+:2] = found_rows[rsp_q_id*2+:2];
    out_msg_next[AEG_MSG_FLG] = rpres_rows[rsp_q_id];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q  <= 2'd0;
      out_wr_q     <= 1'b0;
      out_rd_q     <= 1'b0;
      out_dirty_q  <= 2'b00;
      free_valid_q <= 1'b0;
      free_id_q    <= {AEG_SNP_W{1'b0}};
    end else begin
      out_count_q  <= out_count_q + {1'b0, out_push} - {1'b0, out_fire};
      free_valid_q <= out_fire;
      if (out_fire) begin
        out_rd_q  <= ~out_rd_q;
        free_id_q <= out_id;
      end
      if (out_push) begin
        out_wr_q <= ~out_wr_q;
        out_dirty_q[out_wr_q] <= out_dirty;
      end
    end
  end

  always @(posedge clk) begin
    if (out_push) begin
      out_slot_id_q[out_wr_q] <= rsp_q_id;
      out_msg_q[out_wr_q] <= out_msg_next;
      out_dst_q[out_wr_q] <= home_rows[rsp_q_id*AEG_SOCK_W+:AEG_SOCK_W];
    end
  end

  assign snp_rsp_valid = out_valid;
  assign snp_rsp_msg   = out_msg_q[out_rd_q];
  assign snp_rsp_dst   = out_dst_q[out_rd_q];

  // tracker state
  wire [AEG_OPC_W-1:0] in_opc = in_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W];

  always @(posedge clk or negedge rst_n) begin : b_trk_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < AEG_SNP_N; i = i + 1) begin
        trk_state_q[i] <= TRK_FREE;
      end
    end else begin
      for (i = 0; i < AEG_SNP_N; i = i + 1) begin
        if (accept && alloc_hot_q[i]) begin
          trk_state_q[i] <= TRK_LOOKUP;
        end else if (res_to_llc && res_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_LLC_WAIT;
        end else if (res_search && res_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_WBQ;
        end else if (res_park && res_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_WBQ_WAIT;
        end else if (llc_load_snoop && llc_q_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_LLC;
        end else if (rsp_snoop && rsp_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_WBQ;
        end else if (wbq_park_fire && wbq_park_id_q == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_WBQ;
        end else if (rqt_wbq_valid && rqt_wbq_id == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_RSP;
        end else if (free_valid_q && free_id_q == i[AEG_SNP_W-1:0]) begin
          trk_state_q[i] <= TRK_FREE;
        end
      end
    end
  end

  // tracker payload
  always @(posedge clk) begin : b_trk_payload
    integer i;
    for (i = 0; i < AEG_SNP_N; i = i + 1) begin
      if (accept && alloc_hot_q[i]) begin
        trk_addr_q[i] <= in_msg[AEG_MSG_ADDR_LSB+:AEG_LINE_W];
        trk_hid_q[i]  <= in_msg[AEG_MSG_HID_LSB+:AEG_HOM_W];
        trk_soc_q[i]  <= in_msg[AEG_MSG_SOC_LSB+:AEG_SOCK_W];
        trk_home_q[i] <= home_sel;
        trk_inv_q[i]  <= (in_opc == AEG_MSG_SNP_INV);
      end
      if (res_snoop && res_id == i[AEG_SNP_W-1:0]) begin
        trk_found_q[i] <= AEG_ST_I;
        trk_rpres_q[i] <= rfa_res_region_pres;
      end else if (rsp_snoop && rsp_id == i[AEG_SNP_W-1:0]) begin
        trk_found_q[i] <= rsp_state_q;
      end else if (wbq_hit_write && rqt_wbq_id == i[AEG_SNP_W-1:0]) begin
        trk_found_q[i] <= AEG_ST_M;
      end
    end
  end

endmodule
