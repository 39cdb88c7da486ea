-f rtl/common.f
rtl/router/cj_bellow_mem.sv
dv/unit/bellow_mem/bellow_env.sv
dv/unit/bellow_mem/tb.sv
dv/common/cj_bellow_check.sv
