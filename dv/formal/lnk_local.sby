[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . aeg_lnk_local_queue.v aeg_lnk_local_queue_sva.sv lnk_local.sv --top fv_lnk_local
prep -top fv_lnk_local
# the queue's memory becomes flops here, so a counterexample that reads an
# entry never written still converts to a trace
memory_map

[files]
../../rtl/lnk/aeg_lnk_local_queue.v
../../rtl/lnk/aeg_lnk_local_queue_sva.sv
lnk_local.sv

# the queue keeps two message bits, because the harness drives only those
[file aeg_defs.vh]
localparam AEG_LOCAL_REQ_DEPTH = 5;
localparam AEG_LOCAL_REQ_W = 3;
localparam AEG_MSG_W = 2;
