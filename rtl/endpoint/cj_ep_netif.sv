// Network interface of the endpoint on terminal port TermIndex. The injection side stages requests
// and responses per class and sends each packet whole into the router once it has credits for all of
// its flits. The ejection side collects what the router delivers and hands on whole packets. A
// request's age grows by the cycles it waits here, in both directions, measured on a wait clock
// shared by the two sides.
//
// The router's credit manager for output TermIndex must model the ejection buffer exactly: 3 flits
// reserved per VC and a pool of (eject_depth - 18) / 2 = 16 flits per class, with no shared pool.
// An arrival beyond that is an assertion failure. A packet with a poisoned flit is dropped here and
// counted on cut_o, and its credits are returned like any other.
module cj_ep_netif #(
    parameter cj_pkg::cfg_t Cfg = cj_pkg::DefaultCfg,
    parameter int unsigned TermIndex = 0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cj_pkg::router_cfg_t cfg_i,
    input  cj_pkg::flit_t       inject_req_flit_i,
    output logic                inject_req_ready_o,
    input  cj_pkg::flit_t       inject_rsp_flit_i,
    output logic                inject_rsp_ready_o,
    output cj_pkg::flit_t       eject_req_flit_o,
    input  logic                eject_req_ready_i,
    output cj_pkg::flit_t       eject_rsp_flit_o,
    input  logic                eject_rsp_ready_i,
    output cj_pkg::flit_t       tx_flit_o,
    input  cj_pkg::credit_t     tx_credit_i,
    input  cj_pkg::flit_t       rx_flit_i,
    output cj_pkg::credit_t     rx_credit_o,
    output logic                route_drop_o,
    output logic                cut_o,
    output logic                idle_o,
    output logic                active_o,
    output logic                rsp_route_drop_o,
    input  cj_pkg::estimate_t   estimate_i,
    output logic                nonminimal_o
);

  import cj_pkg::*;

  logic                  inject_waiting;
  logic                  inject_idle;
  logic                  inject_active;
  logic                  eject_waiting;
  logic                  eject_idle;

  // Wait clock for request ages. It runs only while a request waits in this module, and a packet
  // is charged now minus its stamp, which is exact because the clock never stops under it. Its bit
  // 16 is the epoch by which both sides find heads that waited too long for the difference.
  logic [StampWidth-1:0] wait_clock_q;
  logic                  epoch_advance;

  assign epoch_advance = (inject_waiting || eject_waiting) && wait_clock_q[AgeWidth-1:0] == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_clock_q <= '0;
    end else if (inject_waiting || eject_waiting) begin
      wait_clock_q <= wait_clock_q + 1'b1;
    end
  end

  cj_ep_inject #(
      .Cfg      (Cfg),
      .TermIndex(TermIndex)
  ) u_inject (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .wait_clock_i      (wait_clock_q),
      .epoch_advance_i   (epoch_advance),
      .inject_req_flit_i (inject_req_flit_i),
      .inject_req_ready_o(inject_req_ready_o),
      .inject_rsp_flit_i (inject_rsp_flit_i),
      .inject_rsp_ready_o(inject_rsp_ready_o),
      .tx_flit_o         (tx_flit_o),
      .tx_credit_i       (tx_credit_i),
      .route_drop_o      (route_drop_o),
      .rsp_route_drop_o  (rsp_route_drop_o),
      .estimate_i        (estimate_i),
      .nonminimal_o      (nonminimal_o),
      .request_waiting_o (inject_waiting),
      .idle_o            (inject_idle),
      .active_o          (inject_active)
  );

  cj_ep_eject #(
      .Cfg(Cfg)
  ) u_eject (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wait_clock_i     (wait_clock_q),
      .epoch_advance_i  (epoch_advance),
      .rx_flit_i        (rx_flit_i),
      .rx_credit_o      (rx_credit_o),
      .eject_req_flit_o (eject_req_flit_o),
      .eject_req_ready_i(eject_req_ready_i),
      .eject_rsp_flit_o (eject_rsp_flit_o),
      .eject_rsp_ready_i(eject_rsp_ready_i),
      .cut_o            (cut_o),
      .request_waiting_o(eject_waiting),
      .idle_o           (eject_idle)
  );

  assign idle_o   = inject_idle && eject_idle;
  assign active_o = inject_active || !eject_idle;

endmodule
