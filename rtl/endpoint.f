-f rtl/router.f
rtl/endpoint/cj_ep_held.sv
rtl/endpoint/cj_ep_target.sv
rtl/endpoint/cj_ep_route.sv
rtl/endpoint/cj_ep_inject.sv
rtl/endpoint/cj_ep_eject.sv
rtl/endpoint/cj_ep_netif.sv
rtl/endpoint/cj_ep_ring.sv
rtl/endpoint/cj_ep_split.sv
rtl/endpoint/cj_ep_hold.sv
rtl/endpoint/cj_ep_request.sv
rtl/endpoint/cj_ep_lines.sv
rtl/endpoint/cj_ep_check.sv
rtl/endpoint/cj_ep_track.sv
rtl/endpoint/cj_ep_reorder.sv
rtl/endpoint/cj_ep_initiator.sv
rtl/endpoint/cj_endpoint.sv
