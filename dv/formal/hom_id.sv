module fv_hom_id (
    input logic clk,
    input logic [1:0] socket_id,
    input logic rfa_init_done,
    input logic [3:0] lnk_hom_rd_valid,
    input logic [319:0] lnk_hom_rd_msg,
    input logic [3:0] lnk_hom_wb_valid,
    input logic [319:0] lnk_hom_wb_msg,
    input logic lnk_hom_valid,
    input logic [79:0] lnk_hom_msg,
    input logic [1:0] lnk_hom_src,
    input logic [511:0] lnk_hom_data,
    input logic [3:0] lnk_snp_ready,
    input logic lnk_hom_rsp_ready,
    input logic mem_req_ready,
    input logic mem_rsp_valid,
    input logic [5:0] mem_rsp_tag,
    input logic mem_rsp_write,
    input logic [511:0] mem_rsp_data
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // the strap holds still
  logic [1:0] socket_q;

  always_ff @(posedge clk) socket_q <= socket_id;

  always @* begin
    if (rst_n) begin
      assume (socket_id == socket_q);
    end
  end

  logic [3:0] hom_rd_ready;
  logic [3:0] hom_wb_ready;
  logic hom_in_ready;
  logic [3:0] hom_snp_valid;
  logic [319:0] hom_snp_msg;
  logic hom_rsp_valid;
  logic [79:0] hom_rsp_msg;
  logic [1:0] hom_rsp_dst;
  logic [511:0] hom_rsp_data;
  logic mem_req_valid;
  logic mem_req_write;
  logic [41:0] mem_req_addr;
  logic [5:0] mem_req_tag;
  logic [511:0] mem_req_data;
  logic hom_err_valid;
  logic [3:0] hom_err_code;
  logic [31:0] hom_err_info;
  logic mem_rsp_ready;

  aeg_hom u_hom (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .lnk_hom_rd_valid(lnk_hom_rd_valid),
      .hom_rd_ready(hom_rd_ready),
      .lnk_hom_rd_msg(lnk_hom_rd_msg),
      .lnk_hom_wb_valid(lnk_hom_wb_valid),
      .hom_wb_ready(hom_wb_ready),
      .lnk_hom_wb_msg(lnk_hom_wb_msg),
      .lnk_hom_valid(lnk_hom_valid),
      .hom_in_ready(hom_in_ready),
      .lnk_hom_msg(lnk_hom_msg),
      .lnk_hom_src(lnk_hom_src),
      .lnk_hom_data(lnk_hom_data),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .hom_snp_msg(hom_snp_msg),
      .hom_rsp_valid(hom_rsp_valid),
      .lnk_hom_rsp_ready(lnk_hom_rsp_ready),
      .hom_rsp_msg(hom_rsp_msg),
      .hom_rsp_dst(hom_rsp_dst),
      .hom_rsp_data(hom_rsp_data),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_write(mem_req_write),
      .mem_req_addr(mem_req_addr),
      .mem_req_tag(mem_req_tag),
      .mem_req_data(mem_req_data),
      .hom_err_valid(hom_err_valid),
      .hom_err_code(hom_err_code),
      .hom_err_info(hom_err_info),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_ready(mem_rsp_ready),
      .mem_rsp_tag(mem_rsp_tag),
      .mem_rsp_write(mem_rsp_write),
      .mem_rsp_data(mem_rsp_data)
  );

  aeg_hom_id_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .rd_take(u_hom.rd_take),
      .rd_new(u_hom.rd_new),
      .rd_done(u_hom.rd_done),
      .wb_take(u_hom.wb_take),
      .wb_new(u_hom.wb_new),
      .wb_done(u_hom.wb_done),
      .blt_new(u_hom.blt_new),
      .blt_release(u_hom.u_blt.blt_release)
  );

  // induction helpers: the ids in use are the live trackers and valid
  // entries, with the one taken in the last cycle still in the arrival stage
  always @* begin
    if (rst_n) begin
      assert (u_sva.rd_used_q == u_hom.u_arv.rd_used);
      assert (u_sva.wb_used_q == u_hom.u_arv.wb_used);
      assert (u_sva.blt_used_q == (u_hom.blt_valid_q |
          (u_hom.u_blt.new_hot_q & {64{u_hom.u_blt.new_valid_q}})));
    end
  end

endmodule
