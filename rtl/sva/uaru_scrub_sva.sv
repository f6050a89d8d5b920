// Assertions on the scrubber's offers, write-backs and position.
/* verilator lint_off SYNCASYNCNET */
module uaru_scrub_sva
  import uaru_pkg::*;
#(
    parameter logic [63:0] MemMask = '1
) (
    // A checker watches only some fields of the buses it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk,
    input logic                          rst_n,
    input logic                          host_scrub_cmd_busy,
    input logic       [            15:0] csr_scrub_timer,
    input logic       [NumRequester-1:0] fabric_req_ready,
    input logic                          scrub_fabric_req_valid,
    input maint_req_t                    scrub_fabric_req,
    input logic                          scrub_intake_request,
    input logic                          scrub_intake_force,
    input logic                          read_go,
    input logic                          perf_hit,
    input logic                          rsp_corrected_q,
    input logic                          other_posted_q,
    input logic                          waiting,
    input logic       [      MemIdW-1:0] position_mem_q,
    input logic       [  MaintAddrW-1:0] position_addr_q,
    input logic       [  MaintAddrW-1:0] position_last_addr,
    input logic                          position_write_back
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OFFERS
  // The offer rule makes every offer taken in its own cycle
  a_offer_taken :
  assert property (scrub_fabric_req_valid |-> fabric_req_ready[REQ_SCRUB]);
  a_read_no_command :
  assert property (read_go |-> !host_scrub_cmd_busy);
  a_read_is_corrected :
  assert property (scrub_fabric_req_valid && !scrub_fabric_req.write |->
      !scrub_fabric_req.raw && !scrub_fabric_req.flip);
  a_offer_at_position :
  assert property (scrub_fabric_req_valid |->
      scrub_fabric_req.mem == mem_id_e'(position_mem_q) && scrub_fabric_req.addr == position_addr_q);

  // WRITE-BACK
  a_write_after_corrected :
  assert property (scrub_fabric_req_valid && scrub_fabric_req.write |->
      rsp_corrected_q && !other_posted_q && position_write_back);
  a_write_encoded :
  assert property (scrub_fabric_req_valid && scrub_fabric_req.write |->
      !scrub_fabric_req.raw && !scrub_fabric_req.commit && !host_scrub_cmd_busy);

  // ONE ACCESS AT A TIME
  a_perf_when_waiting :
  assert property (perf_hit |-> waiting);

  // BUBBLES
  a_request_is_waiting :
  assert property (scrub_intake_request |-> waiting);
  a_force_pulse :
  assert property (scrub_intake_force |=> !scrub_intake_force);
  a_force_needs_timer :
  assert property (scrub_intake_force |-> $past(csr_scrub_timer) != '0);

  // POSITION
  a_position_walked :
  assert property (MemMask[position_mem_q] && position_addr_q <= position_last_addr);

endmodule

bind uaru_scrub uaru_scrub_sva #(
    .MemMask(MemMask)
) u_scrub_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_scrub_cmd_busy   (host_scrub_cmd_busy),
    .csr_scrub_timer       (csr_scrub_timer),
    .fabric_req_ready      (fabric_req_ready),
    .scrub_fabric_req_valid(scrub_fabric_req_valid),
    .scrub_fabric_req      (scrub_fabric_req),
    .scrub_intake_request  (scrub_intake_request),
    .scrub_intake_force    (scrub_intake_force),
    .read_go               (read_go),
    .perf_hit              (perf_hit),
    .rsp_corrected_q       (rsp_corrected_q),
    .other_posted_q        (other_posted_q),
    .waiting               (waiting),
    .position_mem_q        (position_mem_q),
    .position_addr_q       (position_addr_q),
    .position_last_addr    (last_addr_of[position_mem_q]),
    .position_write_back   (write_back_of[position_mem_q])
);
