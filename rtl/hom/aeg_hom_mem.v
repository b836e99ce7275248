module aeg_hom_mem (
    input wire clk,
    input wire rst_n,

    // tracker requests
    input wire [47:0] rd_mrd,
    input wire [63:0] wr_cand,
    input wire [64*42-1:0] trk_addr_flat,

    // read offered at arrival
    output wire byp_room,
    input wire byp_valid,
    input wire [5:0] byp_trk,
    input wire [41:0] byp_addr,

    // completion fetch
    input wire cf_want,
    input wire [5:0] cf_trk,
    output wire cf_issue,

    // line buffer
    input wire buf_write,
    input wire [5:0] buf_waddr,
    input wire [511:0] buf_wdata,
    output wire [511:0] buf_rdata,

    // tracker events
    output wire wf_issue,
    output wire [5:0] wr_trk,
    output wire rd_load,
    output wire [5:0] rd_load_trk,
    output wire wr_fire,
    output wire [5:0] fire_trk,
    input wire mrsp,
    output reg [63:0] tag_busy_q,

    // memory requests
    output wire mem_req_valid,
    input wire mem_req_ready,
    output wire mem_req_write,
    output wire [41:0] mem_req_addr,
    output wire [5:0] mem_req_tag,
    output wire [511:0] mem_req_data,
    input wire [5:0] mem_rsp_tag
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam TRK_N = AEG_HOM_N;
  localparam TRK_W = AEG_HOM_W;
  localparam LINE_W = AEG_LINE_W;
  localparam DATA_W = AEG_DATA_W;

  integer t;

  // line buffer, one row per tracker
  wire buf_read;
  wire [TRK_W-1:0] buf_raddr;

  aeg_rf_1r1w_512 #(
      .ROWS  (TRK_N),
      .ADDR_W(TRK_W)
  ) u_buf (
      .clk  (clk),
      .read (buf_read),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .write(buf_write),
      .waddr(buf_waddr),
      .whalf(2'b11),
      .wdata(buf_wdata)
  );

  // write staging, the staged tracker kept one-hot so no decode sits in
  // front of the memory request pick
  reg wf_q;
  reg [TRK_N-1:0] wf_hot_q;
  reg wst_valid_q;
  reg [TRK_N-1:0] wst_hot_q;
  reg [DATA_W-1:0] wst_data_q;
  reg cf_first_q;
  wire wr_any;
  wire wf_want;

  // the write pick is registered and checked against the candidates when it
  // is used, because the pick over 64 trackers and the line buffer read
  // address do not fit in one cycle. a write issue leaves the port busy for
  // the next cycle, so the stale pick of that cycle costs nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wr_pick_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRK_W-1:0] wr_pick_trk;
  wire [TRK_N-1:0] wr_pick_hot;
  reg [TRK_W-1:0] wr_trk_q;
  reg [TRK_N-1:0] wr_hot_q;

  aeg_rr_pick #(
      .N(TRK_N),
      .W(TRK_W),
      .ADVANCE_LATE(1)
  ) u_wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wr_cand),
      .advance(wf_issue),
      .any(wr_pick_any),
      .idx(wr_pick_trk),
      .onehot(wr_pick_hot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_trk_q <= {TRK_W{1'b0}};
      wr_hot_q <= {TRK_N{1'b0}};
    end else begin
      wr_trk_q <= wr_pick_trk;
      wr_hot_q <= wr_pick_hot;
    end
  end

  assign wr_any = |(wr_hot_q & wr_cand);
  assign wr_trk = wr_trk_q;

  // one read port for completions and memory writes, taken in turn
  assign wf_want   = wr_any & ~wf_q & ~wst_valid_q;
  assign cf_issue  = cf_want & (~wf_want | cf_first_q);
  assign wf_issue  = wf_want & ~cf_issue;
  assign buf_read  = cf_issue | wf_issue;
  assign buf_raddr = cf_issue ? cf_trk : wr_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_q <= 1'b0;
      wf_hot_q <= {TRK_N{1'b0}};
      wst_valid_q <= 1'b0;
      wst_hot_q <= {TRK_N{1'b0}};
      cf_first_q <= 1'b0;
    end else begin
      wf_q <= wf_issue;
      if (wf_issue) begin
        wf_hot_q <= wr_hot_q;
      end
      if (buf_read) begin
        cf_first_q <= wf_issue;
      end
      if (wf_q) begin
        wst_valid_q <= 1'b1;
        wst_hot_q   <= wf_hot_q;
      end else if (wr_fire) begin
        wst_valid_q <= 1'b0;
      end
    end
  end

  // the staged data is the request data, so it stays until the write is taken
  always @(posedge clk) begin
    if (wf_q) begin
      wst_data_q <= buf_rdata;
    end
  end

  // request register
  reg req_valid_q;
  reg req_write_q;
  reg [LINE_W-1:0] req_addr_q;
  reg [TRK_W-1:0] req_tag_q;

  wire req_free = ~req_valid_q | mem_req_ready;

  // request arbitration
  reg [TRK_N-1:0] mreq_cand;
  wire mreq_any;
  wire [TRK_W-1:0] mreq_trk;
  wire mreq_load = req_free & mreq_any;
  wire [TRK_N-1:0] mem_onehot;
  wire mreq_write = wst_valid_q & (|(mem_onehot & wst_hot_q));

  // a reused tracker waits until the write ack of its previous line frees the tag
  always @* begin
    mreq_cand = {TRK_N{1'b0}};
    for (t = 0; t < RD_N; t = t + 1) begin
      mreq_cand[t] = rd_mrd[t] & ~tag_busy_q[t];
    end
    if (wst_valid_q & ~(req_valid_q & req_write_q)) begin
      mreq_cand = mreq_cand | wst_hot_q;
    end
  end

  aeg_rr_pick #(
      .N(TRK_N),
      .W(TRK_W)
  ) u_mem_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(mreq_cand),
      .advance(req_free),
      .any(mreq_any),
      .idx(mreq_trk),
      .onehot(mem_onehot)
  );

  // the line is selected by the one-hot grant, not its index
  reg [LINE_W-1:0] mreq_addr;

  always @* begin
    mreq_addr = {LINE_W{1'b0}};
    for (t = 0; t < TRK_N; t = t + 1) begin
      mreq_addr = mreq_addr | (trk_addr_flat[t*LINE_W+:LINE_W] & {LINE_W{mem_onehot[t]}});
    end
  end

  // tracker requests come first, an arriving read takes only an idle port
  assign byp_room = req_free & ~mreq_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= {LINE_W{1'b0}};
      req_tag_q   <= {TRK_W{1'b0}};
    end else if (req_free) begin
      req_valid_q <= mreq_any | byp_valid;
      req_write_q <= mreq_any & mreq_write;
      if (mreq_any) begin
        req_addr_q <= mreq_addr;
        req_tag_q  <= mreq_trk;
      end else begin
        req_addr_q <= byp_addr;
        req_tag_q  <= byp_trk;
      end
    end
  end

  assign mem_req_valid = req_valid_q;
  assign mem_req_write = req_write_q;
  assign mem_req_addr  = req_addr_q;
  assign mem_req_tag   = req_tag_q;
  assign mem_req_data  = wst_data_q;

  wire req_fire = req_valid_q & mem_req_ready;

  assign rd_load = mreq_load & ~mreq_write;
  assign rd_load_trk = mreq_trk;
  assign wr_fire = req_fire & req_write_q;
  assign fire_trk = req_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= {TRK_N{1'b0}};
    end else begin
      if (mrsp) begin
        tag_busy_q[mem_rsp_tag] <= 1'b0;
      end
      if (req_fire) begin
        tag_busy_q[req_tag_q] <= 1'b1;
      end
    end
  end

endmodule
