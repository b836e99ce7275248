module aeg_cfg (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,
    input wire [3:0] socket_present,

    // apb4 slave
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    // upper data bits are reserved in every register, and pprot is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire pready,
    output reg [31:0] prdata,
    output wire pslverr,
    output wire irq,

    // active mode
    output wire cfg_filter_en,
    output wire [7:0] cfg_way_mask,
    output wire [3:0] cfg_members,
    output wire cfg_epoch,
    output wire [5:0] cfg_home_shift,
    output wire [7:0] cfg_home_map,
    output wire cfg_req_enable,

    // sweeps
    output reg cfg_swp_way_start,
    output reg cfg_swp_depart_start,
    output reg [1:0] cfg_swp_depart_socket,
    output reg cfg_swp_flush_start,

    // status from the units
    input wire rfa_init_done,
    input wire [1:0] rqt_epoch_active,
    input wire rqt_read_active,
    input wire biv_swp_busy,
    // sweep progress has no register field
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [10:0] biv_swp_progress,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire lnk_err_valid,
    input wire [3:0] lnk_err_code,
    input wire [31:0] lnk_err_info,
    input wire hom_err_valid,
    input wire [3:0] hom_err_code,
    input wire [31:0] hom_err_info,
    input wire rqt_err_valid,
    input wire [3:0] rqt_err_code,
    input wire [31:0] rqt_err_info,
    input wire [2:0] lnk_port_up,
    input wire [3:0] biv_free_mask,

    // event sources
    input wire rfa_res_valid,
    input wire [3:0] rfa_res_type,
    input wire rfa_res_hit,
    input wire rfa_res_retry,
    input wire rfa_res_park_slot,
    input wire rfa_res_vic_valid,
    input wire rfa_res_line_pres,
    input wire llc_snp_valid,
    input wire llc_snp_ready,
    input wire [1:0] llc_snp_opc,
    input wire llc_snp_rsp_valid,
    input wire llc_snp_rsp_ready,
    input wire llc_wb_valid,
    input wire llc_wb_ready,
    input wire llc_wb_opc,
    input wire [3:0] hom_snp_valid,
    input wire [3:0] lnk_snp_ready,
    input wire rqt_req_valid,
    input wire lnk_req_ready,
    input wire [79:0] rqt_req_msg
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // register fields
  localparam HOME_SHIFT_LSB = 0;
  localparam HOME_SHIFT_W = 6;
  localparam HOME_MAP_LSB = 8;
  localparam HOME_MAP_W = 8;
  localparam [HOME_SHIFT_W-1:0] HOME_SHIFT_MIN = 6'd12;
  localparam [HOME_SHIFT_W-1:0] HOME_SHIFT_MAX = 6'd46;
  localparam [HOME_SHIFT_W-1:0] HOME_SHIFT_RESET = 6'd12;
  localparam [HOME_MAP_W-1:0] HOME_MAP_RESET = 8'hE4;
  localparam MODE_FILTER_EN = 0;
  localparam MODE_WAY_MASK_LSB = 8;
  localparam MODE_MEMBERS_LSB = 16;
  localparam MODE_EPOCH = 31;
  localparam STATUS_INIT_DONE = 0;
  localparam STATUS_APPLY_PENDING = 1;
  localparam STATUS_PREV_DRAINED = 2;
  localparam STATUS_SWEEP_BUSY = 3;
  localparam STATUS_DEPARTED = 4;
  localparam STATUS_READS_ACTIVE = 5;
  localparam [1:0] SWEEP_GUARD = 2'd3;
  localparam CNT_REGION_LSB = 6;

  // leave sequence
  localparam [2:0] LV_IDLE = 3'd0;
  localparam [2:0] LV_READS = 3'd1;
  localparam [2:0] LV_FLUSH = 3'd2;
  localparam [2:0] LV_DRAIN = 3'd3;
  localparam [2:0] LV_DEPARTED = 3'd4;

  // running sweep
  localparam [1:0] SW_NONE = 2'd0;
  localparam [1:0] SW_WAY = 2'd1;
  localparam [1:0] SW_DEPART = 2'd2;
  localparam [1:0] SW_FLUSH = 2'd3;

  reg [HOME_SHIFT_W-1:0] home_shift_q;
  reg [HOME_MAP_W-1:0] home_map_q;
  reg shadow_filter_en_q;
  reg [AEG_WAYS-1:0] shadow_way_mask_q;
  reg [AEG_SOCKS-1:0] shadow_members_q;
  reg active_filter_en_q;
  reg [AEG_WAYS-1:0] active_way_mask_q;
  reg [AEG_SOCKS-1:0] active_members_q;
  reg members_loaded_q;
  reg epoch_q;
  reg apply_pending_q;
  reg req_en_q;
  reg leave_q;
  reg [2:0] leave_state_q;
  reg [AEG_ERR_W-1:0] err_status_q;
  reg [31:0] err_info_q;
  reg [AEG_ERR_W-1:0] irq_en_q;
  reg way_sweep_pending_q;
  reg [AEG_SOCKS-1:0] depart_pending_q;
  reg flush_pending_q;
  reg [1:0] sweep_kind_q;
  reg [1:0] sweep_guard_q;

  // member masks take the strap value until the first clock after reset
  wire [AEG_SOCKS-1:0] shadow_members = members_loaded_q ? shadow_members_q : socket_present;
  wire [AEG_SOCKS-1:0] active_members = members_loaded_q ? active_members_q : socket_present;

  // apb decode
  // pready follows the synchronized reset, so no transfer completes while the registers are
  // held in reset and the first cycle after it is already usable
  wire access = psel && penable && rst_n;
  wire write = access && pwrite;
  wire hit_id = paddr == AEG_REG_ID;
  wire hit_home = paddr == AEG_REG_HOME;
  wire hit_shadow = paddr == AEG_REG_MODE_SHADOW;
  wire hit_active = paddr == AEG_REG_MODE_ACTIVE;
  wire hit_apply = paddr == AEG_REG_APPLY;
  wire hit_status = paddr == AEG_REG_STATUS;
  wire hit_req_en = paddr == AEG_REG_REQ_EN;
  wire hit_leave = paddr == AEG_REG_LEAVE;
  wire hit_err_status = paddr == AEG_REG_ERR_STATUS;
  wire hit_err_info = paddr == AEG_REG_ERR_INFO;
  wire hit_irq_en = paddr == AEG_REG_IRQ_EN;
  wire hit_link_status = paddr == AEG_REG_LINK_STATUS;
  wire cnt_index_ok;
  wire [31:0] cnt_rdata;
  wire cnt_llc_idle;
  wire cnt_region = paddr[AEG_APB_AW-1:CNT_REGION_LSB] ==
      AEG_REG_CNT_BASE[AEG_APB_AW-1:CNT_REGION_LSB];
  wire hit_cnt = cnt_region && (paddr[1:0] == 2'd0) && cnt_index_ok;
  wire hit_writable = hit_home || hit_shadow || hit_apply || hit_req_en || hit_leave ||
      hit_err_status || hit_irq_en;
  wire hit_read_only = hit_id || hit_active || hit_status || hit_err_info || hit_link_status ||
      hit_cnt;

  // register images
  wire drained = !rqt_epoch_active[!epoch_q];
  wire sweep_busy = biv_swp_busy || way_sweep_pending_q || (depart_pending_q != 4'd0) ||
      flush_pending_q || (sweep_kind_q != SW_NONE);
  reg [31:0] home_value;
  reg [31:0] shadow_value;
  reg [31:0] active_value;
  reg [31:0] status_value;

  always @(*) begin
    home_value = 32'd0;
    home_value[HOME_SHIFT_LSB+:HOME_SHIFT_W] = home_shift_q;
    home_value[HOME_MAP_LSB+:HOME_MAP_W] = home_map_q;

    shadow_value = 32'd0;
    shadow_value[MODE_FILTER_EN] = shadow_filter_en_q;
    shadow_value[MODE_WAY_MASK_LSB+:AEG_WAYS] = shadow_way_mask_q;
    shadow_value[MODE_MEMBERS_LSB+:AEG_SOCKS] = shadow_members;

    active_value = 32'd0;
    active_value[MODE_FILTER_EN] = active_filter_en_q;
    active_value[MODE_WAY_MASK_LSB+:AEG_WAYS] = active_way_mask_q;
    active_value[MODE_MEMBERS_LSB+:AEG_SOCKS] = active_members;
    active_value[MODE_EPOCH] = epoch_q;

    status_value = 32'd0;
    status_value[STATUS_INIT_DONE] = rfa_init_done;
    status_value[STATUS_APPLY_PENDING] = apply_pending_q;
    status_value[STATUS_PREV_DRAINED] = drained;
    status_value[STATUS_SWEEP_BUSY] = sweep_busy;
    status_value[STATUS_DEPARTED] = leave_state_q == LV_DEPARTED;
    status_value[STATUS_READS_ACTIVE] = rqt_read_active;
  end

  // byte strobes
  function automatic [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge_bytes[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  // reserved bits of the merged images are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] home_write = merge_bytes(home_value, pwdata, pstrb);
  wire [31:0] shadow_write = merge_bytes(shadow_value, pwdata, pstrb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HOME_SHIFT_W-1:0] new_shift = home_write[HOME_SHIFT_LSB+:HOME_SHIFT_W];
  wire [AEG_WAYS-1:0] new_way_mask = shadow_write[MODE_WAY_MASK_LSB+:AEG_WAYS];
  wire low_byte = pstrb[0];

  wire illegal = (hit_home && ((new_shift < HOME_SHIFT_MIN) || (new_shift > HOME_SHIFT_MAX))) ||
      (hit_shadow && (new_way_mask == {AEG_WAYS{1'b0}}));
  wire error = access && (!(hit_writable || hit_read_only) ||
      (pwrite && (hit_read_only || illegal)));
  wire write_ok = write && !error;

  assign pready  = rst_n;
  assign pslverr = error;

  always @(*) begin
    prdata = 32'd0;
    if (access && !pwrite) begin
      case (1'b1)
        hit_id: prdata = AEG_ID_VALUE;
        hit_home: prdata = home_value;
        hit_shadow: prdata = shadow_value;
        hit_active: prdata = active_value;
        hit_status: prdata = status_value;
        hit_req_en: prdata = {31'd0, req_en_q};
        hit_leave: prdata = {31'd0, leave_q};
        hit_err_status: prdata = {{(32 - AEG_ERR_W) {1'b0}}, err_status_q};
        hit_err_info: prdata = err_info_q;
        hit_irq_en: prdata = {{(32 - AEG_ERR_W) {1'b0}}, irq_en_q};
        hit_link_status: prdata = {{(32 - AEG_PORTS) {1'b0}}, lnk_port_up};
        hit_cnt: prdata = cnt_rdata;
        default: prdata = 32'd0;
      endcase
    end
  end

  // epoch switch
  wire [AEG_SOCKS-1:0] self_bit = 4'd1 << socket_id;
  wire [AEG_SOCKS-1:0] added = shadow_members & ~active_members;
  wire [AEG_SOCKS-1:0] removed = active_members & ~shadow_members & ~self_bit;
  wire depart_running = sweep_kind_q == SW_DEPART;
  wire [AEG_SOCKS-1:0] departing = depart_pending_q |
      ({AEG_SOCKS{depart_running}} & (4'd1 << cfg_swp_depart_socket));
  wire apply_hold = (added & departing) != {AEG_SOCKS{1'b0}};
  wire apply_fire = apply_pending_q && drained && !apply_hold;
  wire way_reduced = (active_way_mask_q & ~shadow_way_mask_q) != {AEG_WAYS{1'b0}};
  wire apply_write = write_ok && hit_apply && low_byte && pwdata[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_shift_q <= HOME_SHIFT_RESET;
      home_map_q <= HOME_MAP_RESET;
      shadow_filter_en_q <= 1'b1;
      shadow_way_mask_q <= {AEG_WAYS{1'b1}};
      shadow_members_q <= {AEG_SOCKS{1'b0}};
      active_filter_en_q <= 1'b1;
      active_way_mask_q <= {AEG_WAYS{1'b1}};
      active_members_q <= {AEG_SOCKS{1'b0}};
      members_loaded_q <= 1'b0;
      epoch_q <= 1'b0;
      apply_pending_q <= 1'b0;
      req_en_q <= 1'b1;
      leave_q <= 1'b0;
      irq_en_q <= {AEG_ERR_W{1'b0}};
    end else begin
      members_loaded_q <= 1'b1;
      shadow_members_q <= shadow_members;
      active_members_q <= active_members;

      if (write_ok && hit_home) begin
        home_shift_q <= new_shift;
        home_map_q   <= home_write[HOME_MAP_LSB+:HOME_MAP_W];
      end
      if (write_ok && hit_shadow) begin
        shadow_filter_en_q <= shadow_write[MODE_FILTER_EN];
        shadow_way_mask_q  <= new_way_mask;
        shadow_members_q   <= shadow_write[MODE_MEMBERS_LSB+:AEG_SOCKS];
      end
      if (write_ok && hit_req_en && low_byte) begin
        req_en_q <= pwdata[0];
      end
      if (write_ok && hit_leave && low_byte) begin
        leave_q <= pwdata[0];
      end
      if (write_ok && hit_irq_en && low_byte) begin
        irq_en_q <= pwdata[AEG_ERR_W-1:0];
      end

      // shadow to active in one cycle
      apply_pending_q <= (apply_pending_q && !apply_fire) || apply_write;
      if (apply_fire) begin
        active_filter_en_q <= shadow_filter_en_q;
        active_way_mask_q <= shadow_way_mask_q;
        active_members_q <= shadow_members;
        epoch_q <= !epoch_q;
      end
    end
  end

  // error capture
  function [AEG_ERR_W-1:0] err_bit;
    input valid;
    input [3:0] code;
    begin
      err_bit = (valid && (code < AEG_ERR_W)) ? (4'd1 << code[1:0]) : {AEG_ERR_W{1'b0}};
    end
  endfunction

  // ERR_STATUS writes are never refused, so the clear skips the error decode and keeps the
  // ERR_INFO capture off the address path into pslverr
  wire [AEG_ERR_W-1:0] err_clear = (write && hit_err_status && low_byte) ?
      pwdata[AEG_ERR_W-1:0] : {AEG_ERR_W{1'b0}};
  wire [AEG_ERR_W-1:0] err_kept = err_status_q & ~err_clear;
  wire [AEG_ERR_W-1:0] err_set = err_bit(lnk_err_valid, lnk_err_code) |
      err_bit(hom_err_valid, hom_err_code) | err_bit(rqt_err_valid, rqt_err_code);

  // info of the first source reporting, link ahead of home ahead of requester
  wire [31:0] err_info = lnk_err_valid ? lnk_err_info :
      hom_err_valid ? hom_err_info : rqt_err_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {AEG_ERR_W{1'b0}};
      err_info_q   <= 32'd0;
    end else begin
      err_status_q <= err_kept | err_set;
      if ((err_set != {AEG_ERR_W{1'b0}}) && (err_kept == {AEG_ERR_W{1'b0}})) begin
        err_info_q <= err_info;
      end
    end
  end

  assign irq = (err_status_q & irq_en_q) != {AEG_ERR_W{1'b0}};

  // sweep starts, one at a time
  wire sweep_idle = !biv_swp_busy && (sweep_guard_q == 2'd0);
  wire [AEG_SOCKS-1:0] depart_first = depart_pending_q & (~depart_pending_q + 4'd1);
  reg [1:0] depart_socket;
  integer i;

  always @(*) begin
    depart_socket = 2'd0;
    for (i = AEG_SOCKS - 1; i >= 0; i = i - 1) begin
      if (depart_first[i]) begin
        depart_socket = i[1:0];
      end
    end
  end

  wire start_way = sweep_idle && way_sweep_pending_q;
  wire start_depart = sweep_idle && !way_sweep_pending_q && (depart_pending_q != 4'd0);
  wire start_flush = sweep_idle && !way_sweep_pending_q && (depart_pending_q == 4'd0) &&
      flush_pending_q;
  wire flush_request = (leave_state_q == LV_READS) && leave_q && !rqt_read_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_sweep_pending_q <= 1'b0;
      depart_pending_q <= {AEG_SOCKS{1'b0}};
      flush_pending_q <= 1'b0;
      sweep_kind_q <= SW_NONE;
      sweep_guard_q <= 2'd0;
      cfg_swp_way_start <= 1'b0;
      cfg_swp_depart_start <= 1'b0;
      cfg_swp_depart_socket <= 2'd0;
      cfg_swp_flush_start <= 1'b0;
    end else begin
      cfg_swp_way_start <= start_way;
      cfg_swp_depart_start <= start_depart;
      cfg_swp_flush_start <= start_flush;

      if (sweep_guard_q != 2'd0) begin
        sweep_guard_q <= sweep_guard_q - 2'd1;
      end else if (!biv_swp_busy) begin
        sweep_kind_q <= SW_NONE;
      end

      if (start_way) begin
        way_sweep_pending_q <= 1'b0;
        sweep_kind_q <= SW_WAY;
        sweep_guard_q <= SWEEP_GUARD;
      end else if (start_depart) begin
        cfg_swp_depart_socket <= depart_socket;
        sweep_kind_q <= SW_DEPART;
        sweep_guard_q <= SWEEP_GUARD;
      end else if (start_flush) begin
        flush_pending_q <= 1'b0;
        sweep_kind_q <= SW_FLUSH;
        sweep_guard_q <= SWEEP_GUARD;
      end

      if (apply_fire && way_reduced) begin
        way_sweep_pending_q <= 1'b1;
      end
      depart_pending_q <= (depart_pending_q & ~({AEG_SOCKS{start_depart}} & depart_first)) |
          ({AEG_SOCKS{apply_fire}} & removed);
      if (flush_request) begin
        flush_pending_q <= 1'b1;
      end else if (!leave_q) begin
        flush_pending_q <= 1'b0;
      end
    end
  end

  // event counters and outstanding llc work
  aeg_cfg_cnt u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_line_pres(rfa_res_line_pres),
      .llc_snp_valid(llc_snp_valid),
      .llc_snp_ready(llc_snp_ready),
      .llc_snp_opc(llc_snp_opc),
      .llc_snp_rsp_valid(llc_snp_rsp_valid),
      .llc_snp_rsp_ready(llc_snp_rsp_ready),
      .llc_wb_valid(llc_wb_valid),
      .llc_wb_ready(llc_wb_ready),
      .llc_wb_opc(llc_wb_opc),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .rqt_req_valid(rqt_req_valid),
      .lnk_req_ready(lnk_req_ready),
      .rqt_req_msg(rqt_req_msg),
      .cnt_epoch_flip(apply_fire),
      .cnt_sweep_start(cfg_swp_way_start || cfg_swp_depart_start || cfg_swp_flush_start),
      .cnt_index(paddr[CNT_REGION_LSB-1:2]),
      .cnt_index_ok(cnt_index_ok),
      .cnt_rdata(cnt_rdata),
      .cnt_llc_idle(cnt_llc_idle)
  );

  // departed once no tracker is allocated, every back-invalidation slot is free and no llc
  // snoop or back-invalidation is owed
  wire drain_done = (rqt_epoch_active == 2'b00) && (biv_free_mask == {AEG_BIV_N{1'b1}}) &&
      cnt_llc_idle;

  // leave sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_state_q <= LV_IDLE;
    end else if (!leave_q) begin
      leave_state_q <= LV_IDLE;
    end else begin
      case (leave_state_q)
        LV_IDLE: leave_state_q <= LV_READS;
        LV_READS: begin
          if (flush_request) begin
            leave_state_q <= LV_FLUSH;
          end
        end
        LV_FLUSH: begin
          if (!flush_pending_q && (sweep_kind_q != SW_FLUSH)) begin
            leave_state_q <= LV_DRAIN;
          end
        end
        LV_DRAIN: begin
          if (drain_done) begin
            leave_state_q <= LV_DEPARTED;
          end
        end
        default: leave_state_q <= LV_DEPARTED;
      endcase
    end
  end

  assign cfg_filter_en = active_filter_en_q;
  assign cfg_way_mask = active_way_mask_q;
  assign cfg_members = active_members;
  assign cfg_epoch = epoch_q;
  assign cfg_home_shift = home_shift_q;
  assign cfg_home_map = home_map_q;
  assign cfg_req_enable = req_en_q && !leave_q;

endmodule
