module aeg_cfg_sva (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pready,
    input wire pslverr,
    input wire irq,
    input wire [3:0] err_status_q,
    input wire [3:0] irq_en_q,
    input wire [7:0] cfg_way_mask,
    input wire [5:0] cfg_home_shift,
    input wire cfg_epoch,
    input wire cfg_req_enable,
    input wire leave_q,
    input wire apply_fire,
    input wire [1:0] rqt_epoch_active,
    input wire cfg_swp_way_start,
    input wire cfg_swp_depart_start,
    input wire cfg_swp_flush_start,
    input wire [2:0] leave_state_q,
    input wire drain_done,
    input wire llc_snp_valid,
    input wire llc_snp_ready,
    input wire lnk_err_valid,
    input wire [3:0] lnk_err_code,
    input wire hom_err_valid,
    input wire [3:0] hom_err_code,
    input wire rqt_err_valid,
    input wire [3:0] rqt_err_code,
    input wire [3:0] err_set,
    input wire [3:0] err_kept,
    input wire [31:0] err_info,
    input wire [31:0] err_info_q
);

  localparam [2:0] LV_DEPARTED = 3'd4;

  localparam [5:0] SHIFT_MIN = 6'd12;
  localparam [5:0] SHIFT_MAX = 6'd46;

  // checks start once reset has been asserted, because the state before the first reset is
  // arbitrary and the synchronized reset can read high then
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  wire off = !rst_n || !armed;

  wire any_start = cfg_swp_way_start || cfg_swp_depart_start || cfg_swp_flush_start;

  // apb, no completion in reset and no wait state after it
  a_ready_reset :
  assert property (@(posedge clk) disable iff (!armed) pready == rst_n);
  a_err_in_access :
  assert property (@(posedge clk) disable iff (!armed) pslverr |-> psel && penable && pready);

  // error reports name an ERR_STATUS bit
  a_lnk_err_code :
  assert property (@(posedge clk) disable iff (off) lnk_err_valid |-> lnk_err_code < 4'd4);
  a_hom_err_code :
  assert property (@(posedge clk) disable iff (off) hom_err_valid |-> hom_err_code < 4'd4);
  a_rqt_err_code :
  assert property (@(posedge clk) disable iff (off) rqt_err_valid |-> rqt_err_code < 4'd4);

  // a reported bit is set, and only a write clears one
  a_err_set :
  assert property (@(posedge clk) disable iff (off) err_set != 4'd0 |=>
      (err_status_q & $past(err_set)) == $past(err_set));
  a_err_only_reports :
  assert property (@(posedge clk) disable iff (off) 1'b1 |=>
      (err_status_q & ~$past(err_status_q) & ~$past(err_set)) == 4'd0);

  // ERR_INFO holds the first error since ERR_STATUS was clear
  a_info_first :
  assert property (@(posedge clk) disable iff (off) err_set != 4'd0 && err_kept == 4'd0 |=>
      err_info_q == $past(err_info));
  a_info_kept :
  assert property (@(posedge clk) disable iff (off) err_kept != 4'd0 |=> $stable(err_info_q));

  // interrupt and legal values
  a_irq :
  assert property (@(posedge clk) disable iff (off) irq == ((err_status_q & irq_en_q) != 4'd0));
  a_way_mask :
  assert property (@(posedge clk) disable iff (off) cfg_way_mask != 8'd0);
  a_shift :
  assert property (@(posedge clk) disable iff (off)
      cfg_home_shift >= SHIFT_MIN && cfg_home_shift <= SHIFT_MAX);

  // epoch switch only after the previous epoch drained
  a_flip_drained :
  assert property (@(posedge clk) disable iff (off) apply_fire |-> !rqt_epoch_active[!cfg_epoch]);
  a_flip_cause :
  assert property (@(posedge clk) disable iff (off) !apply_fire |=> $stable(cfg_epoch));

  // reads refused while leaving
  a_leave :
  assert property (@(posedge clk) disable iff (off) leave_q |-> !cfg_req_enable);

  // departed only with nothing owed to or by the llc, and nothing sent to it afterwards
  wire departed = leave_state_q == LV_DEPARTED;
  a_departed_drained :
  assert property (@(posedge clk) disable iff (off) $rose(departed) |-> $past(drain_done));
  a_departed_no_snoop :
  assert property (@(posedge clk) disable iff (off) departed |-> !(llc_snp_valid && llc_snp_ready));

  // one sweep start at a time, spaced apart
  a_one_start :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {cfg_swp_way_start, cfg_swp_depart_start, cfg_swp_flush_start}
  ));
  a_start_spacing :
  assert property (@(posedge clk) disable iff (off) any_start |=> !any_start [* 2]);

endmodule

bind aeg_cfg aeg_cfg_sva u_sva (.*);
