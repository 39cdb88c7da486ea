-f rtl/endpoint.f
dv/unit/ep_target_netif/tb.sv
