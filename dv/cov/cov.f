dv/cov/aeg_rqt_cov.sv
dv/cov/aeg_rfa_cov.sv
dv/cov/aeg_lnk_cov.sv
dv/cov/aeg_biv_cov.sv
dv/cov/aeg_cfg_cov.sv
dv/cov/aeg_top_cov.sv
dv/cov/aeg_cov_bind.sv
