-f rtl/endpoint.f
dv/unit/netif_age/tb.sv
