dv/model/kz_model_pkg.sv
