// =============================================================================
// nsk_cal_chk.sv : assertions on the calibration sequencer
// =============================================================================

module nsk_cal_chk
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) (
  input logic                  clk_core,
  input logic                  rst_core_n,
  input logic                  req_valid,
  input logic [PORT_IDX_W-1:0] req_port,
  input logic [ ECHO_ID_W-1:0] req_id,
  input logic                  req_taken,
  input logic                  push,
  input logic [PORT_IDX_W-1:0] push_port,
  input logic                  sw_push,
  input logic                  cal_busy,
  input logic                  cal_done,
  input logic [ NUM_PORTS-1:0] cal_error
);

  // Echo request held with the same port and id until taken
  a_req_held :
  assert property (
    @(posedge clk_core) disable iff (!rst_core_n)
    req_valid && !req_taken |=> !req_valid || ($stable(
      req_port
  ) && $stable(
      req_id
  )));

  a_req_port_range :
  assert property (
    @(posedge clk_core) disable iff (!rst_core_n)
    req_valid |-> req_port < PORT_IDX_W'(NUM_PORTS)
  );

  // Updates name existing ports, software ones go out the next cycle
  a_push_port_range :
  assert property (
    @(posedge clk_core) disable iff (!rst_core_n)
    push |-> push_port < PORT_IDX_W'(NUM_PORTS) || $past(
      sw_push
  ));

  a_sw_push_forwarded :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) sw_push |=> push);

  // Done is one pulse at the end of a busy period, errors only while busy
  a_done_pulse :
  assert property (
    @(posedge clk_core) disable iff (!rst_core_n)
    cal_done |=> !cal_done && !cal_busy
  );

  a_done_after_busy :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) cal_done |-> $past(cal_busy));

  a_error_while_busy :
  assert property (
    @(posedge clk_core) disable iff (!rst_core_n)
    cal_error != '0 |-> cal_busy || $past(
      cal_busy
  ));

  a_no_request_idle :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) req_valid |-> cal_busy);

endmodule

bind nsk_cal nsk_cal_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_chk (
  .clk_core  (clk_core),
  .rst_core_n(rst_core_n),
  .req_valid (echo.req_valid),
  .req_port  (echo.req_port),
  .req_id    (echo.req_id),
  .req_taken (echo.req_taken),
  .push      (eq.push),
  .push_port (eq.push_port),
  .sw_push   (cfg.eq_push),
  .cal_busy  (stat.cal_busy),
  .cal_done  (stat.cal_done),
  .cal_error (stat.cal_error)
);
