module fv_hom_blt (
    input logic clk,
    input logic pick,
    input logic rd_alloc,
    input logic [1:0] rd_low,
    input logic wb_alloc,
    input logic [3:0] wb_idx,
    input logic [1:0] wb_low,
    input logic [15:0] wb_release,
    input logic done_valid,
    input logic [5:0] done_idx,
    input logic ack_valid,
    input logic [5:0] ack_idx,
    input logic wset_valid,
    input logic [5:0] wset_idx,
    input logic wclr_valid,
    input logic [5:0] wclr_idx
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // four lines are enough, because the table only compares lines for
  // equality and a line that is not tracked never touches the tracked one.
  // the table is read with two line bits, so only those are driven
  wire [41:0] rd_addr = {40'd0, rd_low};
  wire [41:0] wb_addr = {40'd0, wb_low};

  // writeback trackers, live from the cycle after they are taken until the
  // cycle after their release
  logic [15:0] wb_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_live <= '0;
    end else begin
      wb_live <= (wb_live & ~wb_release) | (wb_alloc ? 16'(1) << wb_idx : 16'd0);
    end
  end

  logic blt_avail;
  logic [5:0] blt_new;
  logic [79:0] stg_rd_hit;
  logic [79:0] stg_wb_hit;
  logic stg_wb_same;
  logic [79:0] hld_release;
  logic [63:0] blt_valid_q;
  logic [63:0] blt_done_q;
  logic [63:0] blt_ack_q;

  aeg_hom_blt u_blt (
      .clk(clk),
      .rst_n(rst_n),
      .rd_alloc(rd_alloc),
      .rd_addr(rd_addr),
      .blt_avail(blt_avail),
      .blt_new(blt_new),
      .wb_alloc(wb_alloc),
      .wb_idx(wb_idx),
      .wb_addr(wb_addr),
      .stg_rd_hit(stg_rd_hit),
      .stg_wb_hit(stg_wb_hit),
      .stg_wb_same(stg_wb_same),
      .wb_new_valid_q(),
      .wb_new_idx_q(),
      .wb_new_addr_q(),
      .wb_live(wb_live),
      .wb_release(wb_release),
      .done_valid(done_valid),
      .done_idx(done_idx),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .wset_valid(wset_valid),
      .wset_idx(wset_idx),
      .wclr_valid(wclr_valid),
      .wclr_idx(wclr_idx),
      .hld_release(hld_release),
      .blt_valid_q(blt_valid_q),
      .blt_done_q(blt_done_q),
      .blt_ack_q(blt_ack_q)
  );

  aeg_hom_blt_sva #(
      .LINE_W(2)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .pick(pick),
      .rd_alloc(rd_alloc),
      .rd_addr(rd_low),
      .blt_new(blt_new),
      .wb_alloc(wb_alloc),
      .wb_idx(wb_idx),
      .wb_addr(wb_low),
      .stg_rd_hit(stg_rd_hit),
      .stg_wb_hit(stg_wb_hit),
      .stg_wb_same(stg_wb_same),
      .wb_live(wb_live),
      .hld_release(hld_release),
      .blt_valid_q(blt_valid_q),
      .blt_addr_q(u_blt.blt_addr_q),
      .wb_addr_q(u_blt.wb_addr_q),
      .new_valid_q(u_blt.new_valid_q),
      .new_idx_q(u_blt.new_idx_q),
      .new_addr_q(u_blt.new_addr_q),
      .wb_new_valid_q(u_blt.wb_new_valid_q),
      .wb_new_idx_q(u_blt.wb_new_idx_q),
      .wb_new_addr_q(u_blt.wb_new_addr_q)
  );

  // induction helpers: the tail of the tracked line sits on its newest
  // arrival, and on the predecessor as well in the search cycle
  // a read's entry and every tail are written one cycle after the arrival
  // is taken, so those of last cycle's arrivals are counted here as already
  // written
  wire [79:0] new_hot = (u_blt.new_valid_q ? 80'(1) << u_blt.new_idx_q : '0) |
      (u_blt.wb_new_valid_q ? 80'(1) << (7'd64 + 7'(u_blt.wb_new_idx_q)) : '0);
  wire [79:0] hld_valid = u_sva.hld_valid;
  wire [79:0] tail = u_blt.tail_q | new_hot;
  wire due = u_sva.rd_due_q || u_sva.wb_due_q || u_sva.wb_same_due_q;

  always @* begin
    if (rst_n && u_sva.busy_q) begin
      for (int h = 0; h < 80; h++) begin
        if (hld_valid[h] && tail[h] && u_sva.line_of[h] == u_sva.line_q) begin
          assert ((u_sva.last_vld_q && u_sva.last_q == 7'(h)) || (due && u_sva.due_hit_q[h]) ||
                  (u_sva.wb_same_due_q && h == int'(u_blt.new_idx_q)));
        end
        if (due && u_sva.due_hit_q[h]) begin
          assert (hld_valid[h] && tail[h] && u_sva.line_of[h] == u_sva.line_q);
        end
      end
      if (u_sva.last_vld_q) begin
        assert (hld_valid[u_sva.last_q] && tail[u_sva.last_q]);
        assert (u_sva.line_of[u_sva.last_q] == u_sva.line_q);
      end
    end
    if (rst_n) begin
      assert (!u_sva.rd_due_q || (u_blt.new_valid_q && u_blt.new_addr_q == u_sva.line_q &&
                                  u_sva.last_vld_q &&
                                  (u_sva.last_q == {1'b0, u_blt.new_idx_q} || u_sva.wb_same_due_q)));
      assert (!u_sva.wb_due_q || (u_blt.wb_new_valid_q && u_blt.wb_new_addr_q == u_sva.line_q &&
                                  u_sva.last_vld_q && u_sva.last_q == {3'b100, u_blt.wb_new_idx_q}));
      assert (!u_sva.wb_same_due_q || (u_blt.new_valid_q && u_blt.wb_new_valid_q &&
                                       u_blt.new_addr_q == u_sva.line_q &&
                                       u_blt.wb_new_addr_q == u_sva.line_q));
      assert (!due || u_sva.busy_q);
      assert (!u_sva.last_vld_q || u_sva.last_q < 7'd80);
      assert (!u_sva.last_vld_q || u_sva.busy_q);
      assert ((u_sva.due_hit_q & (u_sva.due_hit_q - 1'b1)) == '0 || !due);
    end
  end

  // a read takes a free entry, a writeback a tracker that is not live, and
  // only a live writeback is released
  always @* begin
    if (rst_n) begin
      assume (!rd_alloc || blt_avail);
      assume (!wb_alloc || !wb_live[wb_idx]);
      assume ((wb_release & ~wb_live) == '0);
    end
  end

endmodule
