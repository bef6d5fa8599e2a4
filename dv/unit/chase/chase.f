-F rtl/common/common.f
-F rtl/chase/chase.f
dv/model/ilc_model.c
dv/unit/chase/chase_ref.c
dv/unit/chase/tb.sv
