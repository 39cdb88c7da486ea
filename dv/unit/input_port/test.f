-f rtl/common.f
rtl/router/cj_bellow_mem.sv
rtl/router/cj_route_compute.sv
rtl/router/cj_progressive.sv
rtl/router/cj_slot_pool.sv
rtl/router/cj_input_list.sv
rtl/router/cj_input_receive.sv
rtl/router/cj_input_cand.sv
rtl/router/cj_input_port.sv
dv/common/cj_route_model.sv
dv/unit/input_port/input_env.sv
dv/unit/input_port/tb.sv
