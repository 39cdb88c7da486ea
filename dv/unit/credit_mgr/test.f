-f rtl/common.f
rtl/router/cj_credit_mgr.sv
dv/common/cj_credit_check.sv
dv/unit/credit_mgr/tb.sv
