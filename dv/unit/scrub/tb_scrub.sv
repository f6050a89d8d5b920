// Scrubber and MEM_INJECT executor side by side on one emulated maintenance bus.
module tb_scrub
  import uaru_pkg::*;
#(
    parameter logic [63:0] MemMask = 64'h0000_0400_0180_2000
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           csr_scrub_enable,
    input  logic        [            15:0] csr_scrub_interval,
    input  logic        [            15:0] csr_scrub_timer,
    input  logic                           fabric_init_done,
    input  logic                           host_scrub_cmd_busy,
    input  logic                           fabric_intake_queue_busy,
    input  logic                           req_scrub_other_valid,
    input  logic        [NumRequester-1:0] fabric_req_ready,
    output logic                           scrub_fabric_req_valid,
    output maint_req_t                     scrub_fabric_req,
    input  maint_perf_t                    fabric_req_perf,
    input  maint_rsp_t                     fabric_req_rsp,
    output logic                           scrub_intake_request,
    output logic                           scrub_intake_force,
    output logic        [            31:0] scrub_csr_position,
    output logic        [            31:0] scrub_csr_passes,
    input  logic                           host_inject_start,
    input  cmd_t                           host_inject_cmd,
    output logic                           inject_host_done,
    output logic        [             7:0] inject_host_status,
    output logic        [    CplDataW-1:0] inject_host_data,
    output logic                           inject_fabric_req_valid,
    output maint_req_t                     inject_fabric_req
);

  cmd_status_e status;
  logic        other_valid;

  // The inject executor offers on the same bus, as in the top level
  assign other_valid = req_scrub_other_valid || inject_fabric_req_valid;

  assign inject_host_status = status;

  uaru_scrub #(
      .MemMask(MemMask)
  ) u_scrub (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_scrub_enable        (csr_scrub_enable),
      .csr_scrub_interval      (csr_scrub_interval),
      .csr_scrub_timer         (csr_scrub_timer),
      .fabric_init_done        (fabric_init_done),
      .host_scrub_cmd_busy     (host_scrub_cmd_busy),
      .fabric_intake_queue_busy(fabric_intake_queue_busy),
      .req_scrub_other_valid   (other_valid),
      .fabric_req_ready        (fabric_req_ready),
      .scrub_fabric_req_valid  (scrub_fabric_req_valid),
      .scrub_fabric_req        (scrub_fabric_req),
      .fabric_req_perf         (fabric_req_perf),
      .fabric_req_rsp          (fabric_req_rsp),
      .scrub_intake_request    (scrub_intake_request),
      .scrub_intake_force      (scrub_intake_force),
      .scrub_csr_position      (scrub_csr_position),
      .scrub_csr_passes        (scrub_csr_passes)
  );

  uaru_mem_inject u_mem_inject (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_inject_start      (host_inject_start),
      .host_inject_cmd        (host_inject_cmd),
      .inject_host_done       (inject_host_done),
      .inject_host_status     (status),
      .inject_host_data       (inject_host_data),
      .inject_fabric_req_valid(inject_fabric_req_valid),
      .inject_fabric_req      (inject_fabric_req),
      .fabric_inject_req_ready(fabric_req_ready[REQ_INJECT]),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp)
  );

endmodule
