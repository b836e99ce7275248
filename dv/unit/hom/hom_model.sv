/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hom_model_pkg;
  `include "aeg_defs.vh"

  typedef int kind_e;
  localparam kind_e K_RD_SHARED = 0;
  localparam kind_e K_RD_OWN = 1;
  localparam kind_e K_WB = 2;

  typedef int phase_e;
  localparam phase_e S_QUEUED = 0;
  localparam phase_e S_ARRIVED = 1;
  localparam phase_e S_OWNER = 2;
  localparam phase_e S_DONE = 3;

  // one request from one requester socket, tracked from queue head to release
  typedef struct {
    int src;
    kind_e kind;
    logic [41:0] line;
    logic [6:0] rid;
    logic [3:0] sset;
    logic replay;
    phase_e phase;
    longint t_arrive;
    longint t_owner;
    // snoops
    logic [3:0] snooped;
    logic [3:0] answered;
    logic [3:0] rsp_found;
    logic [3:0] rsp_pres;
    int dirty_sock;
    logic [511:0] dirty_data;
    bit dirty_seen;
    logic [5:0] snp_hid;
    longint snp_cycle;
    // memory
    bit mem_read;
    logic [5:0] tag;
    bit early_read;
    logic [5:0] early_tag;
    bit mem_write;
    bit write_acked;
    // completion
    bit comp_sent;
    logic [5:0] comp_hid;
    bit ack_sent;
    bit ack_delivered;
    bit wb_cancel;
    logic [511:0] wb_data;
    bit wbdata_delivered;
    logic [511:0] exp_data;
  } req_t;

  function automatic logic [79:0] msg(logic [3:0] opc, logic [41:0] addr, logic [6:0] rid, logic [5:0] hid,
                                      logic [1:0] soc, logic [3:0] set, logic [1:0] st, logic flg);
    logic [79:0] m;
    m = '0;
    m[AEG_MSG_VLD] = 1'b1;
    m[AEG_MSG_OPC_LSB+:4] = opc;
    m[AEG_MSG_ADDR_LSB+:42] = addr;
    m[AEG_MSG_RID_LSB+:7] = rid;
    m[AEG_MSG_HID_LSB+:6] = hid;
    m[AEG_MSG_SOC_LSB+:2] = soc;
    m[AEG_MSG_SET_LSB+:4] = set;
    m[AEG_MSG_ST_LSB+:2] = st;
    m[AEG_MSG_FLG] = flg;
    return m;
  endfunction

  function automatic logic [3:0] m_opc(logic [79:0] m);
    return m[AEG_MSG_OPC_LSB+:4];
  endfunction

  function automatic logic [41:0] m_addr(logic [79:0] m);
    return m[AEG_MSG_ADDR_LSB+:42];
  endfunction

  function automatic logic [6:0] m_rid(logic [79:0] m);
    return m[AEG_MSG_RID_LSB+:7];
  endfunction

  function automatic logic [5:0] m_hid(logic [79:0] m);
    return m[AEG_MSG_HID_LSB+:6];
  endfunction

  function automatic logic [1:0] m_soc(logic [79:0] m);
    return m[AEG_MSG_SOC_LSB+:2];
  endfunction

  function automatic logic [3:0] m_set(logic [79:0] m);
    return m[AEG_MSG_SET_LSB+:4];
  endfunction

  function automatic logic [1:0] m_st(logic [79:0] m);
    return m[AEG_MSG_ST_LSB+:2];
  endfunction

  // granted state of a read from its snoop responses
  function automatic logic [1:0] granted(req_t r);
    if (r.kind == K_RD_OWN) return AEG_ST_E;
    for (int s = 0; s < 4; s++) if (r.sset[s] && r.rsp_found[s]) return AEG_ST_S;
    return AEG_ST_E;
  endfunction

  // region-present vector of the completion
  function automatic logic [3:0] present_vector(req_t r);
    return r.sset & r.rsp_pres;
  endfunction

  // initial memory contents
  function automatic logic [511:0] init_data(logic [41:0] line);
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = 32'(line) * 32'h9E3779B1 ^ 32'(i) * 32'h85EBCA6B ^ 32'(line >> 32);
    return d;
  endfunction

endpackage
