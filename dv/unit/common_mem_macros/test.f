+define+CJ_RAM_MACROS
-f rtl/common.f
-f dv/common/macros/macros.f
dv/unit/common_mem/tb.sv
