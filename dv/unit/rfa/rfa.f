+incdir+dv/unit/rfa
dv/unit/rfa/rfa_model.sv
dv/unit/rfa/rfa_macro_spy.sv
dv/unit/rfa/tb_rfa.sv
