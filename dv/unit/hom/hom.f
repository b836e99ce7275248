+incdir+dv/unit/hom
dv/unit/hom/hom_model.sv
dv/unit/hom/tb_hom.sv
