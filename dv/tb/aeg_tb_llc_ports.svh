    input logic clk,
    input logic rst_n,

    output logic llc_req_valid,
    input logic llc_req_ready,
    output logic llc_req_opc,
    output logic [41:0] llc_req_addr,

    output logic llc_wb_valid,
    input logic llc_wb_ready,
    output logic llc_wb_opc,
    output logic [41:0] llc_wb_addr,
    output logic [511:0] llc_wb_data,

    input logic llc_rsp_valid,
    output logic llc_rsp_ready,
    input logic [41:0] llc_rsp_addr,
    input logic [1:0] llc_rsp_state,
    input logic [511:0] llc_rsp_data,

    input logic llc_snp_valid,
    output logic llc_snp_ready,
    input logic [1:0] llc_snp_opc,
    input logic [41:0] llc_snp_addr,
    input logic [8:0] llc_snp_tag,

    output logic llc_snp_rsp_valid,
    input logic llc_snp_rsp_ready,
    output logic [8:0] llc_snp_rsp_tag,
    output logic [1:0] llc_snp_rsp_state,
    output logic [511:0] llc_snp_rsp_data
