module aeg_hom_blt_sva #(
    parameter LINE_W = 42
) (
    input logic clk,
    // disable iff reads the asynchronous reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic pick,
    input logic rd_alloc,
    input logic [LINE_W-1:0] rd_addr,
    input logic [5:0] blt_new,
    input logic wb_alloc,
    input logic [3:0] wb_idx,
    input logic [LINE_W-1:0] wb_addr,
    input logic [79:0] stg_rd_hit,
    input logic [79:0] stg_wb_hit,
    input logic stg_wb_same,
    input logic [15:0] wb_live,
    input logic [79:0] hld_release,
    input logic [63:0] blt_valid_q,
    input logic [LINE_W-1:0] blt_addr_q[64],
    input logic [LINE_W-1:0] wb_addr_q[16],
    input logic new_valid_q,
    input logic [5:0] new_idx_q,
    input logic [LINE_W-1:0] new_addr_q,
    input logic wb_new_valid_q,
    input logic [3:0] wb_new_idx_q,
    input logic [LINE_W-1:0] wb_new_addr_q
);

  localparam HLD_N = 80;
  localparam IDX_W = 7;
  localparam [IDX_W-1:0] WB_BASE = 64;

  // a read's entry is marked one cycle after its arrival, so the entry taken
  // by last cycle's read already holds its line
  logic [63:0] blt_held;

  always_comb begin
    blt_held = blt_valid_q;
    if (new_valid_q) begin
      blt_held[new_idx_q] = 1'b1;
    end
  end

  wire [HLD_N-1:0] hld_valid = {wb_live, blt_held};

  // line of every holder, written one cycle after the arrival is searched
  logic [LINE_W-1:0] line_of[HLD_N];

  always_comb begin
    for (int b = 0; b < 64; b++) begin
      line_of[b] = (new_valid_q && new_idx_q == 6'(b)) ? new_addr_q : blt_addr_q[b];
    end
    for (int w = 0; w < 16; w++) begin
      line_of[64+w] = (wb_new_valid_q && wb_new_idx_q == 4'(w)) ? wb_new_addr_q : wb_addr_q[w];
    end
  end

  function automatic logic held(input logic [LINE_W-1:0] line);
    held = 1'b0;
    for (int h = 0; h < HLD_N; h++) begin
      if (hld_valid[h] && line_of[h] == line) begin
        held = 1'b1;
      end
    end
  endfunction

  // one tracked line, taken at a read to a line that nobody holds; last_q is
  // its newest arrival while that one still holds it
  logic busy_q;
  logic [LINE_W-1:0] line_q;
  logic last_vld_q;
  logic [IDX_W-1:0] last_q;

  wire rd_line = busy_q && rd_alloc && rd_addr == line_q;
  wire wb_line = busy_q && wb_alloc && wb_addr == line_q;
  wire start = pick && !busy_q && rd_alloc && !held(rd_addr);
  wire start_wb = start && wb_alloc && wb_addr == rd_addr;
  wire last_open = last_vld_q && !hld_release[last_q];
  wire [HLD_N-1:0] last_hot = last_open ? (HLD_N'(1) << last_q) : '0;

  // search result due in the next cycle
  logic rd_due_q;
  logic wb_due_q;
  logic wb_same_due_q;
  logic [HLD_N-1:0] due_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      last_vld_q <= 1'b0;
      rd_due_q <= 1'b0;
      wb_due_q <= 1'b0;
      wb_same_due_q <= 1'b0;
    end else begin
      rd_due_q <= start || rd_line;
      wb_due_q <= wb_line && !rd_line;
      wb_same_due_q <= (wb_line && rd_line) || start_wb;
      due_hit_q <= start ? '0 : last_hot;
      if (start) begin
        busy_q <= 1'b1;
        line_q <= rd_addr;
        last_vld_q <= 1'b1;
        last_q <= start_wb ? WB_BASE + IDX_W'(wb_idx) : IDX_W'(blt_new);
      end else if (wb_line) begin
        last_vld_q <= 1'b1;
        last_q <= WB_BASE + IDX_W'(wb_idx);
      end else if (rd_line) begin
        last_vld_q <= 1'b1;
        last_q <= IDX_W'(blt_new);
      end else if (busy_q && !last_open) begin
        busy_q <= 1'b0;
        last_vld_q <= 1'b0;
      end
    end
  end

  // holders of the tracked line other than its newest one
  logic older_held;

  always_comb begin
    older_held = 1'b0;
    for (int h = 0; h < HLD_N; h++) begin
      if (hld_valid[h] && !hld_release[h] && line_of[h] == line_q && IDX_W'(h) != last_q) begin
        older_held = 1'b1;
      end
    end
  end

  // every arrival waits for exactly the newest earlier holder of its line, so
  // the line is served in arrival order
  a_blt_rd_pred :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_due_q || stg_rd_hit == due_hit_q);
  a_blt_wb_pred :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_due_q || stg_wb_hit == due_hit_q);
  a_blt_wb_same :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_same_due_q || stg_wb_same);

  // releases follow the trackers of the whole home, so the order in which
  // the holders of a line let go is checked in simulation only
`ifndef FORMAL
  a_blt_newest_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(busy_q && last_vld_q && hld_release[last_q]) || !older_held);
`endif

endmodule

`ifndef FORMAL
bind aeg_hom_blt aeg_hom_blt_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pick(1'b1),
    .rd_alloc(rd_alloc),
    .rd_addr(rd_addr),
    .blt_new(blt_new),
    .wb_alloc(wb_alloc),
    .wb_idx(wb_idx),
    .wb_addr(wb_addr),
    .stg_rd_hit(stg_rd_hit),
    .stg_wb_hit(stg_wb_hit),
    .stg_wb_same(stg_wb_same),
    .wb_live(wb_live),
    .hld_release(hld_release),
    .blt_valid_q(blt_valid_q),
    .blt_addr_q(blt_addr_q),
    .wb_addr_q(wb_addr_q),
    .new_valid_q(new_valid_q),
    .new_idx_q(new_idx_q),
    .new_addr_q(new_addr_q),
    .wb_new_valid_q(wb_new_valid_q),
    .wb_new_idx_q(wb_new_idx_q),
    .wb_new_addr_q(wb_new_addr_q)
);
`endif
