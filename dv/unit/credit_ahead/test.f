+define+CJ_CHECK_AHEAD
-f rtl/common.f
rtl/router/cj_credit_mgr.sv
dv/unit/credit_mgr/tb.sv
