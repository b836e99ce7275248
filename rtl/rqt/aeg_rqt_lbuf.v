module aeg_rqt_lbuf #(
    parameter N = 96,
    parameter ROWS = 128,
    parameter ROW_W = 7,
    parameter DATA_W = 512,
    parameter SNP_W = 6
) (
    input wire clk,
    input wire rst_n,

    // fill buffer
    input wire cd_write,
    input wire [ROW_W-1:0] cd_row,
    input wire [DATA_W-1:0] cd_data,
    input wire fill_read,
    input wire [ROW_W-1:0] fill_row,
    output wire [DATA_W-1:0] fill_rdata,

    // writeback buffer writes
    input wire fin_write,
    input wire [ROW_W-1:0] fin_row,
    input wire [DATA_W-1:0] fin_data,
    input wire llc_write,
    input wire [ROW_W-1:0] llc_row,
    input wire [DATA_W-1:0] llc_data,
    output wire hold_busy,
    output wire wb_written,
    output wire [ROW_W-1:0] wb_written_row,

    // writeback buffer reads
    input wire [N-1:0] data_ok,
    input wire rsp_read,
    input wire [ROW_W-1:0] rsp_row,
    output wire rsp_port_ok,
    output wire [DATA_W-1:0] wb_rdata,

    // writeback search answers
    input wire wbq_push,
    input wire [SNP_W-1:0] wbq_push_id,
    input wire wbq_push_hit,
    input wire [ROW_W-1:0] wbq_push_row,
    output wire wbq_ready,
    output wire wbq_out_valid,
    output wire [SNP_W-1:0] wbq_out_id,
    output wire wbq_out_hit,
    output wire [DATA_W-1:0] wbq_out_data
);

  localparam QDEPTH = 4;
  localparam QPTR_W = 2;
  localparam QCNT_W = 3;
  localparam [1:0] BOTH_HALVES = 2'b11;

  // fill buffer. a completion is written one cycle late to keep the tracker search off
  // the macro's write enable. its fill reads the row two cycles after arrival at the
  // earliest, so the late write is never missed.
  reg cd_write_q;
  reg [ROW_W-1:0] cd_row_q;
  reg [DATA_W-1:0] cd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_write_q <= 1'b0;
      cd_row_q   <= {ROW_W{1'b0}};
    end else begin
      cd_write_q <= cd_write;
      cd_row_q   <= cd_row;
    end
  end

  always @(posedge clk) begin
    cd_data_q <= cd_data;
  end

  aeg_rf_1r1w_512 #(
      .ROWS  (ROWS),
      .ADDR_W(ROW_W)
  ) u_fill_buf (
      .clk  (clk),
      .read (fill_read),
      .raddr(fill_row),
      .rdata(fill_rdata),
      .write(cd_write_q),
      .waddr(cd_row_q),
      .whalf(BOTH_HALVES),
      .wdata(cd_data_q)
  );

  // writeback write port, back-invalidation data first
  reg hold_valid_q;
  reg [ROW_W-1:0] hold_row_q;
  reg [DATA_W-1:0] hold_data_q;

  wire wr_hold = !fin_write && hold_valid_q;
  wire wr_llc = !fin_write && !hold_valid_q && llc_write;
  wire to_hold = fin_write && llc_write;

  wire wb_write = fin_write || wr_hold || wr_llc;
  wire [ROW_W-1:0] wb_row = fin_write ? fin_row : (wr_hold ? hold_row_q : llc_row);
  wire [DATA_W-1:0] wb_wdata = fin_write ? fin_data : (wr_hold ? hold_data_q : llc_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_row_q   <= {ROW_W{1'b0}};
    end else if (to_hold) begin
      hold_valid_q <= 1'b1;
      hold_row_q   <= llc_row;
    end else if (wr_hold) begin
      hold_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (to_hold) begin
      hold_data_q <= llc_data;
    end
  end

  assign hold_busy = hold_valid_q;
  assign wb_written = wb_write;
  assign wb_written_row = wb_row;

  // search answer queue
  reg [SNP_W-1:0] q_id_q[0:QDEPTH-1];
  reg q_hit_q[0:QDEPTH-1];
  reg [ROW_W-1:0] q_row_q[0:QDEPTH-1];
  reg [QPTR_W-1:0] q_rd_q;
  reg [QPTR_W-1:0] q_wr_q;
  reg [QCNT_W-1:0] q_cnt_q;

  wire head_valid = (q_cnt_q != {QCNT_W{1'b0}});
  wire [SNP_W-1:0] head_id = q_id_q[q_rd_q];
  wire head_hit = q_hit_q[q_rd_q];
  wire [ROW_W-1:0] head_row = q_row_q[q_rd_q];

  // writeback read port. a response is admitted at its pick and reads one cycle
  // later or after, always before an answer. an answer that loses the port takes the
  // priority, which keeps new readers from being picked until it has read.
  reg prio_wbq_q;
  // padded to the row count, so no row passes the end
  wire [ROWS-1:0] ok_rows = {{(ROWS - N) {1'b0}}, data_ok};
  wire wbq_wants = head_valid && head_hit && ok_rows[head_row];
  wire wbq_grant = wbq_wants && !rsp_read;
  // offered to responses from the priority and the count only, so the queue's head entry
  // stays off the tracker picks. a miss at the head holds responses back for the one
  // cycle in which it pops. the offer is registered from the next priority and count.
  reg port_ok_q;
  assign rsp_port_ok = port_ok_q;

  wire head_pop = head_valid && (!head_hit || wbq_grant);
  wire wb_read = wbq_grant || rsp_read;
  wire [ROW_W-1:0] wb_raddr = wbq_grant ? head_row : rsp_row;

  aeg_rf_1r1w_512 #(
      .ROWS  (ROWS),
      .ADDR_W(ROW_W)
  ) u_wb_buf (
      .clk  (clk),
      .read (wb_read),
      .raddr(wb_raddr),
      .rdata(wb_rdata),
      .write(wb_write),
      .waddr(wb_row),
      .whalf(BOTH_HALVES),
      .wdata(wb_wdata)
  );

  wire [QCNT_W-1:0] q_cnt_next = q_cnt_q + {2'b00, wbq_push} - {2'b00, head_pop};
  wire prio_next = !wbq_grant && (wbq_wants || prio_wbq_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd_q <= {QPTR_W{1'b0}};
      q_wr_q <= {QPTR_W{1'b0}};
      q_cnt_q <= {QCNT_W{1'b0}};
      prio_wbq_q <= 1'b0;
      port_ok_q <= 1'b1;
    end else begin
      if (wbq_push) begin
        q_wr_q <= q_wr_q + 1'b1;
      end
      if (head_pop) begin
        q_rd_q <= q_rd_q + 1'b1;
      end
      q_cnt_q <= q_cnt_next;
      prio_wbq_q <= prio_next;
      port_ok_q <= !(prio_next && (q_cnt_next != {QCNT_W{1'b0}}));
    end
  end

  always @(posedge clk) begin
    if (wbq_push) begin
      q_id_q[q_wr_q]  <= wbq_push_id;
      q_hit_q[q_wr_q] <= wbq_push_hit;
      q_row_q[q_wr_q] <= wbq_push_row;
    end
  end

  // a search is pushed in the cycle after its transfer, so that push counts as taken
  wire [QCNT_W-1:0] q_used = q_cnt_q + {{(QCNT_W - 1) {1'b0}}, wbq_push};
  assign wbq_ready = (q_used < QDEPTH[QCNT_W-1:0]);

  // answer, data straight from the buffer
  reg out_valid_q;
  reg [SNP_W-1:0] out_id_q;
  reg out_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_id_q <= {SNP_W{1'b0}};
      out_hit_q <= 1'b0;
    end else begin
      out_valid_q <= head_pop;
      if (head_pop) begin
        out_id_q  <= head_id;
        out_hit_q <= head_hit;
      end
    end
  end

  assign wbq_out_valid = out_valid_q;
  assign wbq_out_id = out_id_q;
  assign wbq_out_hit = out_hit_q;
  assign wbq_out_data = out_hit_q ? wb_rdata : {DATA_W{1'b0}};

endmodule
