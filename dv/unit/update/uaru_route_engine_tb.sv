// Testbench wrapper that flattens the allocator counter array for cocotb.
module uaru_route_engine_tb
  import uaru_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              host_route_cmd_valid,
    input  cmd_t                              host_route_cmd,
    output logic                              route_host_cmd_ready,
    output logic                              route_host_done_valid,
    output cmd_status_e                       route_host_done_status,
    output logic                              route_fabric_req_valid,
    output maint_req_t                        route_fabric_req,
    input  logic                              fabric_route_req_ready,
    input  maint_perf_t                       fabric_req_perf,
    input  maint_rsp_t                        fabric_req_rsp,
    input  logic        [     BubbleSeqW-1:0] fabric_req_retired_seq,
    input  logic                              fabric_init_done,
    output logic                              update_fabric_ready,
    output logic                              update_intake_pending,
    output logic        [NumAllocator*32-1:0] alloc_free_flat
);

  logic [31:0] route_csr_alloc_free[NumAllocator];

  for (genvar i = 0; i < NumAllocator; i++) begin : g_flat
    assign alloc_free_flat[i*32+:32] = route_csr_alloc_free[i];
  end

  uaru_route_engine u_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_route_cmd_valid   (host_route_cmd_valid),
      .host_route_cmd         (host_route_cmd),
      .route_host_cmd_ready   (route_host_cmd_ready),
      .route_host_done_valid  (route_host_done_valid),
      .route_host_done_status (route_host_done_status),
      .route_fabric_req_valid (route_fabric_req_valid),
      .route_fabric_req       (route_fabric_req),
      .fabric_route_req_ready (fabric_route_req_ready),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp),
      .fabric_req_retired_seq (fabric_req_retired_seq),
      .fabric_init_done       (fabric_init_done),
      .update_fabric_ready    (update_fabric_ready),
      .update_intake_pending  (update_intake_pending),
      .csr_route_move_limit   (MoveLimitDefault),
      .csr_route_bucket_budget(BucketBudgetDefault),
      .route_csr_alloc_free   (route_csr_alloc_free),
      .route_csr_host_routes  (),
      .route_csr_lp_routes    (),
      .route_csr_cuckoo_moves ()
  );

endmodule
