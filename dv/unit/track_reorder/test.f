-f rtl/endpoint.f
dv/unit/track_reorder/tb.sv
