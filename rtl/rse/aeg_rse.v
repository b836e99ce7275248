module aeg_rse (
    input wire [1:0] socket_id,

    // p3 op and set row, whose id and bank and set fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [66:0] rfa_p3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [767:0] rfa_p3_row,
    input wire [7:0] rfa_p3_hit,
    input wire [7:0] rfa_p3_alloc,
    input wire rfa_p3_filter_en,
    input wire [3:0] rfa_p3_members,
    input wire rfa_p3_line_busy,
    input wire rfa_p3_region_busy,
    input wire rfa_p3_slot_hit,
    input wire [63:0] rfa_p3_slot_pres,

    // next state
    output reg [767:0] rse_row,
    output reg rse_row_write,
    output reg [3:0] rse_sset,
    output wire rse_line_pres,
    output wire rse_region_pres,
    output wire rse_changed
);

  `include "aeg_defs.vh"

  localparam SHR_PORTS = AEG_SHR_W;
  localparam ROW_USED_W = AEG_WAYS * AEG_ENT_W;
  localparam ROW_SPARE_W = AEG_ROW_W - ROW_USED_W;
  localparam PTR_W = AEG_WAY_W;
  localparam [PTR_W-1:0] PTR_STEP = 1;

  // op fields
  wire [AEG_OPT_W-1:0] op_type = rfa_p3_op[AEG_OP_TYPE_LSB+:AEG_OPT_W];
  wire [AEG_SOCK_W-1:0] op_soc = rfa_p3_op[AEG_OP_SOC_LSB+:AEG_SOCK_W];
  wire [AEG_SOCKS-1:0] op_mset = rfa_p3_op[AEG_OP_MSET_LSB+:AEG_SOCKS];
  wire [AEG_SOCKS-1:0] op_mpres = rfa_p3_op[AEG_OP_MPRES_LSB+:AEG_SOCKS];
  wire [AEG_SOCKS-1:0] op_mobs = rfa_p3_op[AEG_OP_MOBS_LSB+:AEG_SOCKS];
  wire [AEG_TAG_W-1:0] op_tag = rfa_p3_op[AEG_OP_ADDR_LSB+AEG_LA_TAG_LSB+:AEG_TAG_W];
  wire [AEG_LIDX_W-1:0] op_lidx = rfa_p3_op[AEG_OP_ADDR_LSB+AEG_LA_LIDX_LSB+:AEG_LIDX_W];
  wire [AEG_LINES-1:0] line_mask = {{(AEG_LINES - 1) {1'b0}}, 1'b1} << op_lidx;

  // op classes
  wire is_read = (op_type == AEG_OP_RD_SHARED) || (op_type == AEG_OP_RD_OWN);
  wire is_evict = (op_type == AEG_OP_EVICT_CLEAN) || (op_type == AEG_OP_WB_DIRTY);
  wire is_snoop = (op_type == AEG_OP_SNP_SHARED) || (op_type == AEG_OP_SNP_INV);
  wire is_snp_inv = (op_type == AEG_OP_SNP_INV);
  wire is_merge = (op_type == AEG_OP_MERGE);
  wire is_depart = (op_type == AEG_OP_SWP_DEPART);
  wire is_sweep_evict = (op_type == AEG_OP_SWP_WAY) || (op_type == AEG_OP_SWP_FLUSH);

  // sharer bit i names the i-th other socket in ascending order
  reg [AEG_SOCK_W-1:0] port_socket[0:SHR_PORTS-1];
  reg [SHR_PORTS-1:0] snoop_shr_bit;
  reg [SHR_PORTS-1:0] depart_shr_bit;
  reg [SHR_PORTS-1:0] merge_set_bit;
  reg [SHR_PORTS-1:0] merge_clear_bit;
  integer p;

  always @(*) begin
    for (p = 0; p < SHR_PORTS; p = p + 1) begin
      port_socket[p] = p[AEG_SOCK_W-1:0] + {{(AEG_SOCK_W - 1) {1'b0}}, (p[AEG_SOCK_W-1:0] >= socket_id)};
      snoop_shr_bit[p] = (port_socket[p] == op_soc);
      depart_shr_bit[p] = (port_socket[p] == op_soc);
      merge_set_bit[p] = op_mset[port_socket[p]] && op_mpres[port_socket[p]];
      merge_clear_bit[p] = op_mset[port_socket[p]] && !op_mpres[port_socket[p]] &&
          !op_mobs[port_socket[p]];
    end
  end

  // entry fields per way
  reg [AEG_RST_W-1:0] way_state[0:AEG_WAYS-1];
  reg [AEG_SHR_W-1:0] way_shr[0:AEG_WAYS-1];
  reg [AEG_LINES-1:0] way_pres[0:AEG_WAYS-1];
  reg [AEG_TAG_W-1:0] way_tag[0:AEG_WAYS-1];
  integer w;

  always @(*) begin
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      way_tag[w]   = rfa_p3_row[w*AEG_ENT_W+AEG_ENT_TAG_LSB+:AEG_TAG_W];
      way_pres[w]  = rfa_p3_row[w*AEG_ENT_W+AEG_ENT_PRES_LSB+:AEG_LINES];
      way_shr[w]   = rfa_p3_row[w*AEG_ENT_W+AEG_ENT_SHR_LSB+:AEG_SHR_W];
      way_state[w] = rfa_p3_row[w*AEG_ENT_W+AEG_ENT_ST_LSB+:AEG_RST_W];
    end
  end

  // hit entry before the op
  reg [AEG_RST_W-1:0] hit_state;
  reg [AEG_SHR_W-1:0] hit_shr;
  reg [AEG_LINES-1:0] hit_pres;

  always @(*) begin
    hit_state = {AEG_RST_W{1'b0}};
    hit_shr   = {AEG_SHR_W{1'b0}};
    hit_pres  = {AEG_LINES{1'b0}};
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      if (rfa_p3_hit[w]) begin
        hit_state = hit_state | way_state[w];
        hit_shr   = hit_shr | way_shr[w];
        hit_pres  = hit_pres | way_pres[w];
      end
    end
  end

  wire hit_any = |rfa_p3_hit;

  // allocated way and the next tie-break start
  reg [PTR_W-1:0] alloc_way;

  always @(*) begin
    alloc_way = {PTR_W{1'b0}};
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      if (rfa_p3_alloc[w]) begin
        alloc_way = alloc_way | w[PTR_W-1:0];
      end
    end
  end

  // next entry per way
  reg [AEG_RST_W-1:0] next_state;
  reg [AEG_SHR_W-1:0] next_shr;
  reg [AEG_LINES-1:0] next_pres;
  reg [AEG_TAG_W-1:0] next_tag;
  reg [ROW_SPARE_W-1:0] next_spare;
  reg way_write;

  always @(*) begin
    rse_row = rfa_p3_row;
    rse_row_write = 1'b0;
    for (w = 0; w < AEG_WAYS; w = w + 1) begin
      next_state = way_state[w];
      next_shr   = way_shr[w];
      next_pres  = way_pres[w];
      next_tag   = way_tag[w];
      way_write  = 1'b0;

      if (is_read && rfa_p3_hit[w]) begin
        next_pres = way_pres[w] | line_mask;
        way_write = 1'b1;
      end

      if (is_read && rfa_p3_alloc[w]) begin
        next_state = AEG_RS_UNK;
        next_shr   = {AEG_SHR_W{1'b0}};
        next_pres  = line_mask;
        next_tag   = op_tag;
        way_write  = 1'b1;
      end

      if (is_snoop && rfa_p3_hit[w]) begin
        next_shr = way_shr[w] | snoop_shr_bit;
        if (way_state[w] == AEG_RS_PRV) begin
          next_state = AEG_RS_SHD;
        end
        if (is_snp_inv && !rfa_p3_line_busy) begin
          next_pres = way_pres[w] & ~line_mask;
        end
        way_write = 1'b1;
      end

      if (is_evict && rfa_p3_hit[w]) begin
        next_pres = way_pres[w] & ~line_mask;
        way_write = 1'b1;
      end

      if (is_merge && rfa_p3_hit[w]) begin
        next_shr   = (way_shr[w] | merge_set_bit) & ~merge_clear_bit;
        next_state = (|next_shr) ? AEG_RS_SHD : AEG_RS_PRV;
        way_write  = 1'b1;
      end

      if (is_depart && (way_state[w] != AEG_RS_INV)) begin
        next_shr = way_shr[w] & ~depart_shr_bit;
        if ((way_state[w] == AEG_RS_SHD) && !(|next_shr)) begin
          next_state = AEG_RS_PRV;
        end
        way_write = 1'b1;
      end

      // evicted entries are cleared whole so an invalid way has no presence
      if (is_sweep_evict && rfa_p3_alloc[w]) begin
        next_state = AEG_RS_INV;
        next_shr   = {AEG_SHR_W{1'b0}};
        next_pres  = {AEG_LINES{1'b0}};
        next_tag   = {AEG_TAG_W{1'b0}};
        way_write  = 1'b1;
      end

      rse_row[w*AEG_ENT_W+:AEG_ENT_W] = {next_state, next_shr, next_pres, next_tag};
      rse_row_write = rse_row_write | way_write;
    end

    next_spare = rfa_p3_row[AEG_ROW_W-1:ROW_USED_W];
    if (is_read && (|rfa_p3_alloc)) begin
      next_spare[PTR_W-1:0] = alloc_way + PTR_STEP;
    end
    rse_row[AEG_ROW_W-1:ROW_USED_W] = next_spare;
  end

  assign rse_changed = |(rse_row ^ rfa_p3_row);

  // snoop set of a read
  wire [AEG_SOCKS-1:0] self_mask = {{(AEG_SOCKS - 1) {1'b0}}, 1'b1} << socket_id;
  wire [AEG_SOCKS-1:0] other_members = rfa_p3_members & ~self_mask;
  reg  [AEG_SOCKS-1:0] hit_shr_sockets;

  always @(*) begin
    hit_shr_sockets = {AEG_SOCKS{1'b0}};
    for (p = 0; p < SHR_PORTS; p = p + 1) begin
      hit_shr_sockets[port_socket[p]] = hit_shr[p];
    end
  end

  always @(*) begin
    rse_sset = {AEG_SOCKS{1'b0}};
    if (is_read) begin
      if (!rfa_p3_filter_en || !hit_any || (hit_state == AEG_RS_UNK) ||
          (hit_state == AEG_RS_INV)) begin
        rse_sset = other_members;
      end else if (hit_state == AEG_RS_SHD) begin
        rse_sset = hit_shr_sockets & other_members;
      end
    end
  end

  // presence answers
  wire hit_line_pres = |(hit_pres & line_mask);
  wire slot_line_pres = |(rfa_p3_slot_pres & line_mask);

  assign rse_line_pres   = hit_line_pres || (rfa_p3_slot_hit && slot_line_pres);
  assign rse_region_pres = (hit_any && (|hit_pres)) || rfa_p3_region_busy || rfa_p3_slot_hit;

endmodule
