module aeg_top_cov (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,

    // result bus
    input wire res_valid,
    input wire [3:0] res_type,
    input wire [1:0] res_soc,
    input wire res_park_slot,
    input wire res_slot_hit,
    input wire [1:0] res_slot,
    input wire res_vic_valid,
    input wire [1:0] res_vic_slot,

    // apb writes and link transmit
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire pready,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [2:0] tx_valid,
    input wire [2:0] tx_ready,
    input wire [767:0] tx_flit,

    // llc evictions and snoops
    input wire wb_valid,
    input wire wb_ready,
    input wire [41:0] wb_addr,
    input wire snp_valid,
    input wire snp_ready,
    input wire [1:0] snp_opc,
    input wire [41:0] snp_addr,

    // writeback search
    input wire wbq_valid,
    input wire wbq_ready
);

  localparam [3:0] OP_RD_SHARED = 4'd1;
  localparam [3:0] OP_RD_OWN = 4'd2;
  localparam [3:0] OP_SNP_SHARED = 4'd6;
  localparam [3:0] OP_SNP_INV = 4'd7;
  localparam [11:0] REG_LEAVE = 12'h01c;
  localparam [3:0] MSG_SNP_RSP = 4'd5;
  localparam [3:0] MSG_SNP_DATA = 4'd10;
  localparam [1:0] FLIT_HDR = 2'd1;
  localparam [3:0] MSG_SNP_SHARED = 4'd3;
  localparam [3:0] MSG_SNP_INV = 4'd4;
  localparam [1:0] LLC_BACK_INV = 2'd2;

  // per slot, a remote snoop and a parked local read of its region
  wire read_res = res_valid && ((res_type == OP_RD_SHARED) || (res_type == OP_RD_OWN));
  wire snoop_res = res_valid && ((res_type == OP_SNP_SHARED) || (res_type == OP_SNP_INV)) &&
      (res_soc != socket_id);
  reg [3:0] slot_snooped_q;
  reg [3:0] slot_read_q;
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_snooped_q <= 4'd0;
      slot_read_q <= 4'd0;
    end else begin
      for (s = 0; s < 4; s = s + 1) begin
        if (res_vic_valid && (res_vic_slot == s)) begin
          slot_snooped_q[s] <= 1'b0;
          slot_read_q[s] <= 1'b0;
        end else if (res_slot_hit && (res_slot == s)) begin
          if (snoop_res) begin
            slot_snooped_q[s] <= 1'b1;
          end
          if (read_res && res_park_slot) begin
            slot_read_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // snoop answers sent after LEAVE was written
  reg leave_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_q <= 1'b0;
    end else if (psel && penable && pwrite && pready && (paddr == REG_LEAVE)) begin
      leave_q <= pwdata[0];
    end
  end

  reg answer_sent;
  integer p;
  integer k;
  always @(*) begin
    answer_sent = 1'b0;
    for (p = 0; p < 3; p = p + 1) begin
      if (tx_valid[p] && tx_ready[p] && (tx_flit[p*256+:2] == FLIT_HDR)) begin
        for (k = 0; k < 3; k = k + 1) begin
          if (tx_flit[p*256+2+k*80] && ((tx_flit[p*256+3+k*80+:4] == MSG_SNP_RSP) ||
              (tx_flit[p*256+3+k*80+:4] == MSG_SNP_DATA))) begin
            answer_sent = 1'b1;
          end
        end
      end
    end
  end

  // an eviction refused for more than the one cycle of a buffer write conflict
  reg wb_refused_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_refused_q <= 1'b0;
    end else begin
      wb_refused_q <= wb_valid && !wb_ready;
    end
  end

  // snoop copies of one home tracker on different ports, by the cycle of the first copy
  reg [31:0] now_q;
  reg [41:0] copy_addr_q[0:63];
  reg [31:0] copy_cycle_q[0:63];
  reg [2:0] copy_ports_q[0:63];
  reg copies_apart_q;
  reg [2:0] data_left_q[0:2];
  reg [79:0] copy_slot;
  reg [5:0] copy_hid;
  integer c;
  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= 32'd0;
      copies_apart_q <= 1'b0;
      for (c = 0; c < 64; c = c + 1) begin
        copy_ports_q[c] = 3'd0;
      end
      for (c = 0; c < 3; c = c + 1) begin
        data_left_q[c] = 3'd0;
      end
    end else begin
      now_q <= now_q + 32'd1;
      copies_apart_q <= 1'b0;
      for (c = 0; c < 3; c = c + 1) begin
        if (tx_valid[c] && tx_ready[c] && (data_left_q[c] != 3'd0)) begin
          data_left_q[c] = data_left_q[c] - 3'd1;
        end else if (tx_valid[c] && tx_ready[c] && (tx_flit[c*256+:2] == FLIT_HDR)) begin
          for (q = 0; q < 3; q = q + 1) begin
            copy_slot = tx_flit[c*256+2+q*80+:80];
            if (copy_slot[0] && copy_slot[4]) begin
              data_left_q[c] = data_left_q[c] + 3'd2;
            end
            copy_hid  = copy_slot[59:54];
            if (copy_slot[0] && ((copy_slot[4:1] == MSG_SNP_SHARED) ||
                (copy_slot[4:1] == MSG_SNP_INV))) begin
              if ((copy_ports_q[copy_hid] != 3'd0) && !copy_ports_q[copy_hid][c] &&
                  (copy_addr_q[copy_hid] == copy_slot[46:5])) begin
                copy_ports_q[copy_hid][c] = 1'b1;
                if (copy_cycle_q[copy_hid] != now_q) begin
                  copies_apart_q <= 1'b1;
                end
              end else begin
                copy_ports_q[copy_hid] = 3'd0;
                copy_ports_q[copy_hid][c] = 1'b1;
                copy_addr_q[copy_hid] = copy_slot[46:5];
                copy_cycle_q[copy_hid] = now_q;
              end
            end
          end
        end
      end
    end
  end

  eviction_held: cover property (@(posedge clk) disable iff (!rst_n)
      wb_refused_q && wb_valid && !wb_ready);
  snoop_meets_held_eviction: cover property (@(posedge clk) disable iff (!rst_n)
      snp_valid && snp_ready && (snp_opc != LLC_BACK_INV) && wb_valid && !wb_ready &&
      (snp_addr == wb_addr));
  search_refused: cover property (@(posedge clk) disable iff (!rst_n)
      wbq_valid && !wbq_ready);
  snoop_copies_apart: cover property (@(posedge clk) disable iff (!rst_n)
      copies_apart_q);
  backinv_meets_snoop_and_read: cover property (@(posedge clk) disable iff (!rst_n)
      |(slot_snooped_q & slot_read_q));
  leave_with_answers_on_link: cover property (@(posedge clk) disable iff (!rst_n)
      leave_q && answer_sent);

endmodule
