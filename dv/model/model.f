+incdir+dv/model
dv/model/hk_model_pkg.sv
