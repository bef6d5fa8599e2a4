-f dv/model/model.f
dv/model/ilc_model_tb.sv
