[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 26

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -I . aeg_rfa_arb.v aeg_rfa_arb_sva.sv rfa_arb.sv --top fv_rfa_arb
prep -top fv_rfa_arb

[files]
../../rtl/include/aeg_defs.vh
../../rtl/rfa/aeg_rfa_arb.v
../../rtl/rfa/aeg_rfa_arb_sva.sv
rfa_arb.sv
