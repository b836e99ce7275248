module aeg_hom (
    input wire clk,
    // the bound checker samples the reset in its disable condition
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wire [1:0] socket_id,
    input wire rfa_init_done,

    // request queue heads, source socket s in bits [80*s +: 80]
    input  wire [  3:0] lnk_hom_rd_valid,
    output wire [  3:0] hom_rd_ready,
    input  wire [319:0] lnk_hom_rd_msg,
    input  wire [  3:0] lnk_hom_wb_valid,
    output wire [  3:0] hom_wb_ready,
    input  wire [319:0] lnk_hom_wb_msg,

    // responses, acks and writeback data
    input wire lnk_hom_valid,
    output wire hom_in_ready,
    input wire [79:0] lnk_hom_msg,
    input wire [1:0] lnk_hom_src,
    input wire [511:0] lnk_hom_data,

    // snoops, destination socket d on bit d and bits [80*d +: 80]
    output wire [  3:0] hom_snp_valid,
    input  wire [  3:0] lnk_snp_ready,
    output wire [319:0] hom_snp_msg,

    // completions and writeback grants
    output wire hom_rsp_valid,
    input wire lnk_hom_rsp_ready,
    output wire [79:0] hom_rsp_msg,
    output wire [1:0] hom_rsp_dst,
    output wire [511:0] hom_rsp_data,

    // memory
    output wire mem_req_valid,
    input wire mem_req_ready,
    output wire mem_req_write,
    output wire [41:0] mem_req_addr,
    output wire [5:0] mem_req_tag,
    output wire [511:0] mem_req_data,
    output wire hom_err_valid,
    output wire [3:0] hom_err_code,
    output wire [31:0] hom_err_info,
    input wire mem_rsp_valid,
    output wire mem_rsp_ready,
    input wire [5:0] mem_rsp_tag,
    input wire mem_rsp_write,
    input wire [511:0] mem_rsp_data
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam WB_N = AEG_HOM_WB_N;
  localparam TRK_N = AEG_HOM_N;
  localparam TRK_W = AEG_HOM_W;
  localparam WB_W = 4;
  localparam HLD_W = 7;
  localparam BLT_N = AEG_BLT_N;
  localparam HLD_N = BLT_N + AEG_HOM_WB_N;
  localparam SRC_N = AEG_SOCKS;
  localparam SRC_W = AEG_SOCK_W;
  localparam LINE_W = AEG_LINE_W;
  localparam DATA_W = AEG_DATA_W;
  localparam RID_W = AEG_RQT_W;
  localparam ST_W = 2;
  localparam [TRK_W-1:0] WB_BASE = RD_N;

  // writeback tracker w is tracker 48 + w
  localparam [1:0] WB_TOP = 2'b11;

  // nothing is taken while this unit is in reset, even with the filter up
  reg up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  wire init_done = rfa_init_done & up_q;

  // read trackers
  reg [RD_N-1:0] rd_live_q;
  reg [RD_N-1:0] rd_wait_q;
  reg [RD_N-1:0] rd_ser_q;
  reg [RD_N-1:0] rd_mrd_q;
  reg [RD_N-1:0] rd_mout_q;
  reg [RD_N-1:0] rd_mret_q;
  reg [RD_N-1:0] rd_disc_q;
  reg [RD_N-1:0] rd_held_q;
  reg [RD_N-1:0] rd_dirty_q;
  reg [RD_N-1:0] rd_wsel_q;
  reg [RD_N-1:0] rd_wdone_q;
  reg [RD_N-1:0] rd_csel_q;
  reg [RD_N-1:0] rd_csent_q;
  reg [SRC_N-1:0] rd_todo_q[0:RD_N-1];
  reg [SRC_N-1:0] rd_pend_q[0:RD_N-1];
  reg [SRC_N-1:0] rd_pres_q[0:RD_N-1];
  reg [HLD_W-1:0] rd_pred_q[0:RD_N-1];
  reg rd_own_q[0:RD_N-1];
  reg [RID_W-1:0] rd_rid_q[0:RD_N-1];
  reg [SRC_W-1:0] rd_soc_q[0:RD_N-1];
  reg [SRC_N-1:0] rd_sset_q[0:RD_N-1];
  reg [TRK_W-1:0] rd_blt_q[0:RD_N-1];
  reg [TRK_W-1:0] rd_wblt_q[0:RD_N-1];

  // writeback trackers
  wire [WB_N-1:0] wb_live_q;
  wire [WB_N-1:0] wb_wait_q;
  wire [WB_N-1:0] wb_gsel_q;
  wire [WB_N-1:0] wb_data_q;
  wire [WB_N-1:0] wb_cancel_q;
  wire [WB_N-1:0] wb_wsel_q;

  // every tracker
  reg [LINE_W-1:0] trk_addr_q[0:TRK_N-1];
  // the writeback tags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_N-1:0] tag_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  integer t;
  integer w;
  integer d;

  // flat views of the tracker fields, tracker t in each field's slice t
  wire [RD_N*SRC_N-1:0] rd_todo_flat;
  wire [RD_N*SRC_N-1:0] rd_pend_flat;
  wire [RD_N-1:0] rd_own;
  wire [RD_N*SRC_W-1:0] rd_soc_flat;
  wire [RD_N*RID_W-1:0] rd_rid_flat;
  wire [RD_N*SRC_N-1:0] rd_sset_flat;
  wire [RD_N*TRK_W-1:0] rd_blt_flat;
  wire [RD_N*SRC_N-1:0] rd_pres_flat;
  wire [WB_N*RID_W-1:0] wb_rid_flat;
  wire [WB_N*SRC_W-1:0] wb_soc_flat;
  wire [TRK_N*LINE_W-1:0] trk_addr_flat;

  genvar g;
  generate
    for (g = 0; g < RD_N; g = g + 1) begin : g_rd_flat
      assign rd_todo_flat[g*SRC_N+:SRC_N] = rd_todo_q[g];
      assign rd_pend_flat[g*SRC_N+:SRC_N] = rd_pend_q[g];
      assign rd_own[g] = rd_own_q[g];
      assign rd_soc_flat[g*SRC_W+:SRC_W] = rd_soc_q[g];
      assign rd_rid_flat[g*RID_W+:RID_W] = rd_rid_q[g];
      assign rd_sset_flat[g*SRC_N+:SRC_N] = rd_sset_q[g];
      assign rd_blt_flat[g*TRK_W+:TRK_W] = rd_blt_q[g];
      assign rd_pres_flat[g*SRC_N+:SRC_N] = rd_pres_q[g];
    end
    for (g = 0; g < TRK_N; g = g + 1) begin : g_addr
      assign trk_addr_flat[g*LINE_W+:LINE_W] = trk_addr_q[g];
    end
  endgenerate

  // arrival
  wire rd_take;
  wire [TRK_W-1:0] rd_new;
  wire rd_idle_any;
  wire [LINE_W-1:0] rd_msg_addr;
  wire rd_msg_own;
  wire [RID_W-1:0] rd_msg_rid;
  wire [SRC_W-1:0] rd_msg_soc;
  wire [SRC_N-1:0] rd_msg_sset;
  wire [TRK_W-1:0] blt_new;
  wire blt_avail;
  wire wb_take;
  wire [WB_W-1:0] wb_new;
  wire [LINE_W-1:0] wb_msg_addr;
  wire [RID_W-1:0] wb_msg_rid;
  wire [SRC_W-1:0] wb_msg_soc;
  wire [HLD_N-1:0] stg_rd_hit;
  wire res_valid_q;
  wire [TRK_W-1:0] res_trk_q;
  wire [HLD_W-1:0] res_pred_q;
  wire [SRC_N-1:0] res_sset_q;
  wire res_own;
  wire res_disc;
  wire res_wait;
  wire [HLD_N-1:0] stg_wb_hit;
  wire stg_wb_same;
  wire [LINE_W-1:0] wb_stg_addr;

  // a writeback tracker goes live at the end of its arrival stage, and holds
  // its line for the table from that stage on
  reg [WB_N-1:0] wb_stg_hot;
  wire wb_stg_valid;
  wire [WB_W-1:0] wb_stg_idx;

  always @* begin
    wb_stg_hot = {WB_N{1'b0}};
    if (wb_stg_valid) begin
      wb_stg_hot[wb_stg_idx] = 1'b1;
    end
  end

  aeg_hom_arv u_arv (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .socket_id(socket_id),
      .lnk_hom_rd_valid(lnk_hom_rd_valid),
      .hom_rd_ready(hom_rd_ready),
      .lnk_hom_rd_msg(lnk_hom_rd_msg),
      .lnk_hom_wb_valid(lnk_hom_wb_valid),
      .hom_wb_ready(hom_wb_ready),
      .lnk_hom_wb_msg(lnk_hom_wb_msg),
      .rd_live(rd_live_q),
      .tag_busy(tag_busy[RD_N-1:0]),
      .blt_avail(blt_avail),
      .wb_live(wb_live_q),
      .rd_take(rd_take),
      .rd_new(rd_new),
      .rd_idle_any(rd_idle_any),
      .rd_addr(rd_msg_addr),
      .rd_own(rd_msg_own),
      .rd_rid(rd_msg_rid),
      .rd_soc(rd_msg_soc),
      .rd_sset(rd_msg_sset),
      .wb_take(wb_take),
      .wb_new(wb_new),
      .wb_addr(wb_msg_addr),
      .wb_rid(wb_msg_rid),
      .wb_soc(wb_msg_soc)
  );

  // response input stage
  wire [SRC_W-1:0] in_src_q;
  wire [DATA_W-1:0] in_data_q;
  wire [TRK_W-1:0] in_hid;
  wire [WB_W-1:0] in_wb;
  wire [ST_W-1:0] in_st;
  wire in_flg;
  wire in_buf_busy;
  wire in_snp_ok;
  wire in_dirty;
  wire in_ack_ok;
  wire [BLT_N-1:0] blt_valid_q;
  wire [BLT_N-1:0] blt_done_q;
  wire [BLT_N-1:0] blt_ack_q;
  wire in_wbd_ok;
  // message kinds before their checks, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire in_snp;
  wire in_ack;
  wire in_wbd;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_hom_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .lnk_hom_valid(lnk_hom_valid),
      .hom_in_ready(hom_in_ready),
      .lnk_hom_msg(lnk_hom_msg),
      .lnk_hom_src(lnk_hom_src),
      .lnk_hom_data(lnk_hom_data),
      .rd_todo_flat(rd_todo_flat),
      .rd_pend_flat(rd_pend_flat),
      .wb_gsel(wb_gsel_q),
      .wb_data(wb_data_q),
      .blt_valid(blt_valid_q),
      .blt_done(blt_done_q),
      .blt_ack(blt_ack_q),
      .in_src_q(in_src_q),
      .in_data_q(in_data_q),
      .in_hid(in_hid),
      .in_wb(in_wb),
      .in_st(in_st),
      .in_flg(in_flg),
      .in_buf_busy(in_buf_busy),
      .in_snp(in_snp),
      .in_snp_ok(in_snp_ok),
      .in_dirty(in_dirty),
      .in_ack(in_ack),
      .in_ack_ok(in_ack_ok),
      .in_wbd(in_wbd),
      .in_wbd_ok(in_wbd_ok),
      .hom_err_valid(hom_err_valid),
      .hom_err_code(hom_err_code),
      .hom_err_info(hom_err_info)
  );

  // line buffer
  wire [DATA_W-1:0] buf_rdata;
  reg buf_write;
  reg [TRK_W-1:0] buf_waddr;
  reg [DATA_W-1:0] buf_wdata;

  assign mem_rsp_ready = init_done & ~in_buf_busy;

  wire mrsp = mem_rsp_valid & mem_rsp_ready;
  wire mrsp_rd = mrsp & ~mem_rsp_write & (mem_rsp_tag < WB_BASE);
  wire mrsp_wr = mrsp & mem_rsp_write;
  wire [TRK_W-1:0] mrsp_trk = mem_rsp_tag;
  wire mrsp_dirty = (mrsp_trk < WB_BASE) ? rd_dirty_q[mrsp_trk] : 1'b0;
  wire mrsp_mout = (mrsp_trk < WB_BASE) ? rd_mout_q[mrsp_trk] : 1'b0;
  // the answer of an early read can come before its discard is written
  wire mrsp_disc = ((mrsp_trk < WB_BASE) ? rd_disc_q[mrsp_trk] : 1'b0) | (res_disc & (res_trk_q == mrsp_trk));

  // dirty data that arrived first is kept over the memory data, and the data
  // of a discarded early read is never written. address and data are chosen by
  // the arrival alone, so the tag lookups of a memory response reach only the
  // write enables and not the 512 data pins.
  wire buf_from_arrival = in_dirty | (in_wbd_ok & ~in_flg);

  always @* begin
    buf_write = buf_from_arrival | (mrsp_rd & ~mrsp_dirty & ~mrsp_disc);
    buf_waddr = buf_from_arrival ? in_hid : mrsp_trk;
    buf_wdata = buf_from_arrival ? in_data_q : mem_rsp_data;
  end

  // blocked lines
  wire [HLD_N-1:0] hld_release;
  wire [(1<<HLD_W)-1:0] hld_release_all = {{((1 << HLD_W) - HLD_N) {1'b0}}, hld_release};
  wire [WB_N-1:0] wb_done;
  wire [TRK_W-1:0] mrsp_wblt = (mrsp_trk < WB_BASE) ? rd_wblt_q[mrsp_trk] : {TRK_W{1'b0}};
  wire [TRK_W-1:0] in_blt = (in_hid < WB_BASE) ? rd_blt_q[in_hid] : {TRK_W{1'b0}};

  // a sent completion opens its entry to CompAck one cycle later, which keeps
  // the late response ready away from the table
  wire rsp_comp_fire;
  wire [TRK_W-1:0] rsp_trk_q;
  reg comp_done_q;
  reg [TRK_W-1:0] comp_blt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_done_q <= 1'b0;
      comp_blt_q  <= {TRK_W{1'b0}};
    end else begin
      comp_done_q <= rsp_comp_fire;
      if (rsp_comp_fire) begin
        comp_blt_q <= (rsp_trk_q < WB_BASE) ? rd_blt_q[rsp_trk_q] : {TRK_W{1'b0}};
      end
    end
  end

  aeg_hom_blt u_blt (
      .clk(clk),
      .rst_n(rst_n),
      .rd_alloc(rd_take),
      .rd_addr(rd_msg_addr),
      .blt_avail(blt_avail),
      .blt_new(blt_new),
      .wb_alloc(wb_take),
      .wb_idx(wb_new),
      .wb_addr(wb_msg_addr),
      .stg_rd_hit(stg_rd_hit),
      .stg_wb_hit(stg_wb_hit),
      .stg_wb_same(stg_wb_same),
      .wb_new_valid_q(wb_stg_valid),
      .wb_new_idx_q(wb_stg_idx),
      .wb_new_addr_q(wb_stg_addr),
      .wb_live(wb_live_q | wb_stg_hot),
      .wb_release(wb_done),
      .done_valid(comp_done_q),
      .done_idx(comp_blt_q),
      .ack_valid(in_ack_ok),
      .ack_idx(in_hid),
      .wset_valid(in_dirty),
      .wset_idx(in_blt),
      .wclr_valid(mrsp_wr & (mem_rsp_tag < WB_BASE)),
      .wclr_idx(mrsp_wblt),
      .hld_release(hld_release),
      .blt_valid_q(blt_valid_q),
      .blt_done_q(blt_done_q),
      .blt_ack_q(blt_ack_q)
  );


  // serialization and arrival stage
  wire ser_any;
  wire [RD_N-1:0] ser_hot;
  wire rd_byp;
  wire mem_byp_room;
  wire ser_load;
  wire [LINE_W-1:0] ser_next_addr;
  wire ser_next_own;
  wire [SRC_W-1:0] ser_next_soc;
  wire [RID_W-1:0] ser_next_rid;
  wire [SRC_N-1:0] ser_next_sset;
  wire [TRK_W-1:0] ser_next_trk;
  wire stg_valid_q;
  wire stg_byp_q;
  wire [TRK_W-1:0] stg_trk_q;
  wire [LINE_W-1:0] stg_addr_q;
  wire stg_own_q;
  wire [RID_W-1:0] stg_rid_q;
  wire [SRC_W-1:0] stg_soc_q;
  wire [SRC_N-1:0] stg_sset_q;
  wire [TRK_W-1:0] stg_blt_q;
  // the search outcome in its own cycle is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire stg_byp;
  /* verilator lint_on UNUSEDSIGNAL */
  wire stg_byp_cancel;

  aeg_hom_ser u_ser (
      .clk(clk),
      .rst_n(rst_n),
      .ser_req(rd_live_q & ~rd_wait_q & ~rd_ser_q),
      .rd_addr_flat(trk_addr_flat[RD_N*LINE_W-1:0]),
      .rd_own(rd_own),
      .rd_soc_flat(rd_soc_flat),
      .rd_rid_flat(rd_rid_flat),
      .rd_sset_flat(rd_sset_flat),
      .rd_take(rd_take),
      .rd_new(rd_new),
      .rd_idle_any(rd_idle_any),
      .rd_addr(rd_msg_addr),
      .rd_msg_own(rd_msg_own),
      .rd_soc(rd_msg_soc),
      .rd_rid(rd_msg_rid),
      .rd_sset(rd_msg_sset),
      .rd_blt(blt_new),
      .stg_hit(stg_rd_hit),
      .hld_release(hld_release),
      .mem_byp_room(mem_byp_room),
      .ser_any(ser_any),
      .ser_hot(ser_hot),
      .rd_byp(rd_byp),
      .ser_load(ser_load),
      .ser_next_addr(ser_next_addr),
      .ser_next_own(ser_next_own),
      .ser_next_soc(ser_next_soc),
      .ser_next_rid(ser_next_rid),
      .ser_next_sset(ser_next_sset),
      .ser_next_trk(ser_next_trk),
      .stg_valid_q(stg_valid_q),
      .stg_byp_q(stg_byp_q),
      .stg_trk_q(stg_trk_q),
      .stg_addr_q(stg_addr_q),
      .stg_own_q(stg_own_q),
      .stg_rid_q(stg_rid_q),
      .stg_soc_q(stg_soc_q),
      .stg_sset_q(stg_sset_q),
      .stg_blt_q(stg_blt_q),
      .stg_byp(stg_byp),
      .stg_byp_cancel(stg_byp_cancel),
      .res_valid_q(res_valid_q),
      .res_trk_q(res_trk_q),
      .res_pred_q(res_pred_q),
      .res_sset_q(res_sset_q),
      .res_own(res_own),
      .res_disc(res_disc),
      .res_wait(res_wait)
  );

  // serialized request, kept here with the observation points
  reg ser_valid_q;
  reg [LINE_W-1:0] ser_addr_q;
  reg ser_own_q;
  reg [SRC_W-1:0] ser_soc_q;
  reg [RID_W-1:0] ser_rid_q;
  reg [SRC_N-1:0] ser_sset_q;
  reg [TRK_W-1:0] ser_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_valid_q <= 1'b0;
      ser_addr_q  <= {LINE_W{1'b0}};
      ser_own_q   <= 1'b0;
      ser_soc_q   <= {SRC_W{1'b0}};
      ser_rid_q   <= {RID_W{1'b0}};
      ser_sset_q  <= {SRC_N{1'b0}};
      ser_trk_q   <= {TRK_W{1'b0}};
    end else begin
      ser_valid_q <= ser_any | rd_byp;
      if (ser_load) begin
        ser_addr_q <= ser_next_addr;
        ser_own_q  <= ser_next_own;
        ser_soc_q  <= ser_next_soc;
        ser_rid_q  <= ser_next_rid;
        ser_sset_q <= ser_next_sset;
        ser_trk_q  <= ser_next_trk;
      end
    end
  end

  // observation points, read by the testbench only
  /* verilator lint_off UNUSED */
  wire hom_ser_valid = ser_valid_q & ~stg_byp_cancel;
  wire [LINE_W-1:0] hom_ser_addr = ser_addr_q;
  wire [AEG_OPC_W-1:0] hom_ser_opc = ser_own_q ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED;
  wire [SRC_W-1:0] hom_ser_rsoc = ser_soc_q;
  wire [RID_W-1:0] hom_ser_rid = ser_rid_q;
  wire [SRC_N-1:0] hom_ser_sset = ser_sset_q;
  wire [TRK_W-1:0] hom_ser_tag = ser_trk_q;
  /* verilator lint_on UNUSED */

  // snoop and completion messages
  reg [RD_N-1:0] cmp_cand;
  wire [SRC_N*RD_N-1:0] snp_take_flat;
  wire cf_want;
  wire cf_issue;
  wire [TRK_W-1:0] cmp_trk;
  wire go_load;
  wire [WB_W-1:0] go_wb;

  always @* begin
    for (t = 0; t < RD_N; t = t + 1) begin
      cmp_cand[t] = rd_ser_q[t] & ~(|rd_todo_q[t]) & ~(|rd_pend_q[t]) & rd_mret_q[t] & ~rd_csel_q[t];
    end
  end

  aeg_hom_msg u_msg (
      .clk(clk),
      .rst_n(rst_n),
      .rd_todo_flat(rd_todo_flat),
      .rd_own(rd_own),
      .rd_soc_flat(rd_soc_flat),
      .rd_rid_flat(rd_rid_flat),
      .rd_blt_flat(rd_blt_flat),
      .rd_pres_flat(rd_pres_flat),
      .rd_held(rd_held_q),
      .cmp_cand(cmp_cand),
      .trk_addr_flat(trk_addr_flat),
      .go_cand(wb_live_q & ~wb_wait_q & ~wb_gsel_q),
      .wb_rid_flat(wb_rid_flat),
      .wb_soc_flat(wb_soc_flat),
      .cf_want(cf_want),
      .cmp_trk(cmp_trk),
      .cf_issue(cf_issue),
      .buf_rdata(buf_rdata),
      .snp_take_flat(snp_take_flat),
      .go_load(go_load),
      .go_wb(go_wb),
      .rsp_comp_fire(rsp_comp_fire),
      .rsp_trk_q(rsp_trk_q),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .hom_snp_msg(hom_snp_msg),
      .hom_rsp_valid(hom_rsp_valid),
      .lnk_hom_rsp_ready(lnk_hom_rsp_ready),
      .hom_rsp_msg(hom_rsp_msg),
      .hom_rsp_dst(hom_rsp_dst),
      .hom_rsp_data(hom_rsp_data)
  );

  // memory port and line buffer
  reg [TRK_N-1:0] wr_cand;
  // a tracker whose early read was discarded reads again only after that
  // read has been answered, because both use the tracker's tag
  wire [RD_N-1:0] mrd_cand = rd_mrd_q & ~rd_disc_q;
  wire wf_issue;
  wire [TRK_W-1:0] wr_trk;
  wire mreq_rd_load;
  wire [TRK_W-1:0] mreq_rd_trk;
  wire mreq_wr_fire;
  wire [TRK_W-1:0] mreq_fire_trk;

  always @* begin
    for (t = 0; t < RD_N; t = t + 1) begin
      wr_cand[t] = rd_dirty_q[t] & rd_mret_q[t] & ~rd_wsel_q[t];
    end
    for (w = 0; w < WB_N; w = w + 1) begin
      wr_cand[RD_N+w] = wb_data_q[w] & ~wb_cancel_q[w] & ~wb_wsel_q[w];
    end
  end

  aeg_hom_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd_mrd(mrd_cand),
      .wr_cand(wr_cand),
      .trk_addr_flat(trk_addr_flat),
      .byp_room(mem_byp_room),
      .byp_valid(rd_byp),
      .byp_trk(rd_new),
      .byp_addr(rd_msg_addr),
      .cf_want(cf_want),
      .cf_trk(cmp_trk),
      .cf_issue(cf_issue),
      .buf_write(buf_write),
      .buf_waddr(buf_waddr),
      .buf_wdata(buf_wdata),
      .buf_rdata(buf_rdata),
      .wf_issue(wf_issue),
      .wr_trk(wr_trk),
      .rd_load(mreq_rd_load),
      .rd_load_trk(mreq_rd_trk),
      .wr_fire(mreq_wr_fire),
      .fire_trk(mreq_fire_trk),
      .mrsp(mrsp),
      .tag_busy_q(tag_busy),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_write(mem_req_write),
      .mem_req_addr(mem_req_addr),
      .mem_req_tag(mem_req_tag),
      .mem_req_data(mem_req_data),
      .mem_rsp_tag(mem_rsp_tag)
  );

  // tracker release
  reg [RD_N-1:0] rd_done;
  wire mreq_rd_wr_fire = mreq_wr_fire & (mreq_fire_trk < WB_BASE);

  always @* begin
    for (t = 0; t < RD_N; t = t + 1) begin
      rd_done[t] = rd_live_q[t] & rd_csent_q[t] & rd_mret_q[t] & (~rd_dirty_q[t] | rd_wdone_q[t]);
    end
  end


  // read tracker state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live_q  <= {RD_N{1'b0}};
      rd_wait_q  <= {RD_N{1'b0}};
      rd_ser_q   <= {RD_N{1'b0}};
      rd_mrd_q   <= {RD_N{1'b0}};
      rd_mout_q  <= {RD_N{1'b0}};
      rd_mret_q  <= {RD_N{1'b0}};
      rd_disc_q  <= {RD_N{1'b0}};
      rd_held_q  <= {RD_N{1'b0}};
      rd_dirty_q <= {RD_N{1'b0}};
      rd_wsel_q  <= {RD_N{1'b0}};
      rd_wdone_q <= {RD_N{1'b0}};
      rd_csel_q  <= {RD_N{1'b0}};
      rd_csent_q <= {RD_N{1'b0}};
      for (t = 0; t < RD_N; t = t + 1) begin
        rd_todo_q[t] <= {SRC_N{1'b0}};
        rd_pend_q[t] <= {SRC_N{1'b0}};
        rd_pres_q[t] <= {SRC_N{1'b0}};
        rd_pred_q[t] <= {HLD_W{1'b0}};
      end
    end else begin
      for (t = 0; t < RD_N; t = t + 1) begin
        if (rd_done[t]) begin
          rd_live_q[t]  <= 1'b0;
          rd_ser_q[t]   <= 1'b0;
          rd_mret_q[t]  <= 1'b0;
          rd_dirty_q[t] <= 1'b0;
          rd_wsel_q[t]  <= 1'b0;
          rd_wdone_q[t] <= 1'b0;
          rd_csel_q[t]  <= 1'b0;
          rd_csent_q[t] <= 1'b0;
          rd_held_q[t]  <= 1'b0;
          rd_pres_q[t]  <= {SRC_N{1'b0}};
        end
        if (rd_wait_q[t] & hld_release_all[rd_pred_q[t]]) begin
          rd_wait_q[t] <= 1'b0;
        end
      end

      // arrival stage, the tracker is taken one cycle after arrival so the
      // late local request drives none of the 48 trackers, the read offered
      // on arrival is out, and the predecessor of an earlier use of the
      // tracker must not end its wait
      if (stg_valid_q) begin
        rd_live_q[stg_trk_q] <= 1'b1;
        rd_wait_q[stg_trk_q] <= 1'b1;
      end
      if (stg_byp_q) begin
        rd_mout_q[stg_trk_q] <= 1'b1;
      end

      // search result
      if (res_valid_q) begin
        rd_wait_q[res_trk_q] <= res_wait;
        rd_pred_q[res_trk_q] <= res_pred_q;
        if (res_own) begin
          rd_ser_q[res_trk_q]  <= 1'b1;
          rd_todo_q[res_trk_q] <= res_sset_q;
          rd_pend_q[res_trk_q] <= res_sset_q;
        end
        if (res_disc) begin
          rd_disc_q[res_trk_q] <= 1'b1;
        end
      end

      // owner of its line
      for (t = 0; t < RD_N; t = t + 1) begin
        if (ser_hot[t]) begin
          rd_ser_q[t]  <= 1'b1;
          rd_mrd_q[t]  <= 1'b1;
          rd_todo_q[t] <= rd_sset_q[t];
          rd_pend_q[t] <= rd_sset_q[t];
        end
      end

      // snoop copies in the pick registers, one socket each
      for (t = 0; t < RD_N; t = t + 1) begin
        for (d = 0; d < SRC_N; d = d + 1) begin
          if (snp_take_flat[d*RD_N+t]) begin
            rd_todo_q[t][d] <= 1'b0;
          end
        end
      end

      // snoop response
      if (in_snp_ok) begin
        rd_pend_q[in_hid][in_src_q] <= 1'b0;
        if (in_flg) begin
          rd_pres_q[in_hid][in_src_q] <= 1'b1;
        end
        if (in_st != AEG_ST_I) begin
          rd_held_q[in_hid] <= 1'b1;
        end
        if (in_dirty) begin
          rd_dirty_q[in_hid] <= 1'b1;
        end
      end

      // memory
      if (mreq_rd_load) begin
        rd_mrd_q[mreq_rd_trk]  <= 1'b0;
        rd_mout_q[mreq_rd_trk] <= 1'b1;
      end
      if (mreq_rd_wr_fire) begin
        rd_wdone_q[mreq_fire_trk] <= 1'b1;
      end
      // the data of a discarded read is dropped, and its answer only frees the tag
      if (mrsp_rd & mrsp_mout) begin
        rd_mout_q[mrsp_trk] <= 1'b0;
        rd_disc_q[mrsp_trk] <= 1'b0;
        if (!mrsp_disc) begin
          rd_mret_q[mrsp_trk] <= 1'b1;
        end
      end

      // line buffer reads
      if (cf_issue) begin
        rd_csel_q[cmp_trk] <= 1'b1;
      end
      if (rsp_comp_fire) begin
        rd_csent_q[rsp_trk_q] <= 1'b1;
      end
      if (wf_issue & (wr_trk < WB_BASE)) begin
        rd_wsel_q[wr_trk] <= 1'b1;
      end
    end
  end

  // tracker fields
  always @(posedge clk) begin
    // fields are written from the arrival stages, before anything reads them,
    // so the late arriving request loads only the stage registers
    if (stg_valid_q) begin
      trk_addr_q[stg_trk_q] <= stg_addr_q;
      rd_own_q[stg_trk_q]   <= stg_own_q;
      rd_rid_q[stg_trk_q]   <= stg_rid_q;
      rd_soc_q[stg_trk_q]   <= stg_soc_q;
      rd_sset_q[stg_trk_q]  <= stg_sset_q;
      rd_blt_q[stg_trk_q]   <= stg_blt_q;
    end
    if (wb_stg_valid) begin
      trk_addr_q[{WB_TOP, wb_stg_idx}] <= wb_stg_addr;
    end
    if (mreq_rd_wr_fire) begin
      rd_wblt_q[mreq_fire_trk] <= (mreq_fire_trk < WB_BASE) ? rd_blt_q[mreq_fire_trk] : {TRK_W{1'b0}};
    end
  end

  // writeback tracker state
  aeg_hom_wbt u_wbt (
      .clk(clk),
      .rst_n(rst_n),
      .wb_take(wb_take),
      .wb_new(wb_new),
      .stg_hit(stg_wb_hit),
      .stg_same(stg_wb_same),
      .blt_new(blt_new),
      .wb_rid(wb_msg_rid),
      .wb_soc(wb_msg_soc),
      .hld_release(hld_release),
      .go_load(go_load),
      .go_wb(go_wb),
      .data_valid(in_wbd_ok),
      .data_wb(in_wb),
      .data_cancel(in_flg),
      .wsel_valid(wf_issue & (wr_trk >= WB_BASE)),
      .wsel_wb(wr_trk[WB_W-1:0]),
      .wack_valid(mrsp_wr & (mem_rsp_tag >= WB_BASE)),
      .wack_wb(mem_rsp_tag[WB_W-1:0]),
      .wb_live_q(wb_live_q),
      .wb_wait_q(wb_wait_q),
      .wb_gsel_q(wb_gsel_q),
      .wb_data_q(wb_data_q),
      .wb_cancel_q(wb_cancel_q),
      .wb_wsel_q(wb_wsel_q),
      .wb_done(wb_done),
      .wb_rid_flat(wb_rid_flat),
      .wb_soc_flat(wb_soc_flat)
  );

endmodule
