[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . aeg_hom_blt.v aeg_hom_blt_sva.sv hom_blt.sv --top fv_hom_blt
prep -top fv_hom_blt

[files]
aeg_hom_blt.v ../../rtl/hom/aeg_hom_blt.v
aeg_hom_blt_sva.sv ../../rtl/hom/aeg_hom_blt_sva.sv
aeg_prefix.vh ../../rtl/include/aeg_prefix.vh
hom_blt.sv

# the table keeps two line bits, because the harness offers four lines
[file aeg_defs.vh]
localparam AEG_LINE_W = 2;
localparam AEG_HOM_W = 6;
localparam AEG_BLT_N = 64;
localparam AEG_HOM_WB_N = 16;
