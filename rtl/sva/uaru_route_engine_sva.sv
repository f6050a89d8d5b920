// Route update engine ordering, handshake and reclaim checks.
module uaru_route_engine_sva
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           host_route_cmd_valid,
    input logic                           route_host_cmd_ready,
    input logic                           route_host_done_valid,
    input logic                           walk_fabric_req_valid,
    input logic                           copy_fabric_req_valid,
    input logic                           control_fabric_req_valid,
    input logic                           route_fabric_req_valid,
    input maint_req_t                     route_fabric_req,
    input logic                           fabric_route_req_ready,
    input logic                           control_alloc_req_valid,
    input logic                           control_alloc_free_valid,
    input logic                           control_reclaim_push_valid,
    input logic                           reclaim_alloc_free_valid,
    input logic                           alloc_reclaim_free_ready,
    input logic                           copy_control_done,
    input logic                           copy_control_error,
    input logic                           control_busy,
    input logic                           update_intake_pending,
    input logic       [  CopyCreditW-1:0] copy_fifo_fill,
    input logic       [  CopyCreditW-1:0] copy_credit_used,
    input logic                           host_fabric_req_valid,
    input logic                           lp_fabric_req_valid,
    input logic                           host_dispatch_busy,
    input logic                           lp_dispatch_busy,
    input logic                           host_dispatch_done,
    input logic                           lp_dispatch_done,
    input logic       [              3:0] host_outstanding,
    input logic       [              3:0] lp_outstanding,
    input logic       [  BucketBudgetW:0] host_bucket_reads,
    input logic       [   MoveLimitW-1:0] csr_route_move_limit,
    input logic       [BucketBudgetW-1:0] csr_route_bucket_budget,
    input logic       [             31:0] lp_used_entries,
    input logic       [             31:0] route_csr_lp_routes
);

  // A released reclaim head waits at most this long for its allocator. The
  // engine returns at most MaxBlockList blocks of an aborted command first.
  localparam int unsigned ReclaimWaitBound = 64;

  logic       command_active_q;
  logic       written_q;
  logic       committed_q;
  logic       copy_failed_q;
  logic [6:0] reclaim_wait_q;
  logic       command_taken;
  logic       req_taken;

  assign command_taken = host_route_cmd_valid && route_host_cmd_ready;
  assign req_taken = route_fabric_req_valid && fabric_route_req_ready;

  // COMMAND HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_active_q <= 1'b0;
      written_q <= 1'b0;
      committed_q <= 1'b0;
      copy_failed_q <= 1'b0;
      reclaim_wait_q <= '0;
    end else begin
      if (command_taken) begin
        command_active_q <= 1'b1;
        written_q <= 1'b0;
        committed_q <= 1'b0;
        copy_failed_q <= 1'b0;
      end else begin
        if (route_host_done_valid) command_active_q <= 1'b0;
        if (req_taken && route_fabric_req.write) written_q <= 1'b1;
        if (req_taken && route_fabric_req.commit) committed_q <= 1'b1;
        if (copy_control_done && copy_control_error) copy_failed_q <= 1'b1;
      end
      if (reclaim_alloc_free_valid && !alloc_reclaim_free_ready) begin
        reclaim_wait_q <= reclaim_wait_q + 7'd1;
      end else begin
        reclaim_wait_q <= '0;
      end
    end
  end

  // Lint sees the reset as both synchronous and asynchronous once it
  // is sampled by a disable condition.
  /* verilator lint_off SYNCASYNCNET */

  // REQUEST PORT
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        walk_fabric_req_valid,
        copy_fabric_req_valid,
        control_fabric_req_valid,
        host_fabric_req_valid,
        lp_fabric_req_valid
      }
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    route_fabric_req_valid && !fabric_route_req_ready |=>
      route_fabric_req_valid && $stable(
      route_fabric_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    route_fabric_req_valid |-> route_fabric_req.requester == REQ_ROUTE && !route_fabric_req.raw);
  assert property (@(posedge clk) disable iff (!rst_n)
    route_fabric_req_valid && route_fabric_req.commit |-> route_fabric_req.write);

  // COMMAND ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
    command_taken |-> !command_active_q || route_host_done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) route_host_done_valid |-> command_active_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    route_fabric_req_valid |-> command_active_q && !committed_q);
  assert property (@(posedge clk) disable iff (!rst_n) control_alloc_req_valid |-> !written_q);
  assert property (@(posedge clk) disable iff (!rst_n) route_fabric_req_valid |-> !copy_failed_q);
  assert property (@(posedge clk) disable iff (!rst_n) control_reclaim_push_valid |-> committed_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    !(control_alloc_req_valid && control_alloc_free_valid));
  assert property (@(posedge clk) disable iff (!rst_n) control_busy |-> update_intake_pending);

  // RECLAIM AND COPY BUFFER
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_wait_q < 7'(ReclaimWaitBound));
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_fifo_fill <= copy_credit_used && copy_credit_used <= CopyCreditW'(CopyFifoDepth));

  // HOST TABLE AND LONG-PREFIX ENGINES
  // One engine at a time, and a done only once every access was performed
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {control_busy, host_dispatch_busy, lp_dispatch_busy}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    host_dispatch_done |-> host_outstanding == '0 && !host_fabric_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    lp_dispatch_done |-> lp_outstanding == '0 && !lp_fabric_req_valid);
  // The register file holds both limits steady while a command runs
  assert property (@(posedge clk) disable iff (!rst_n) host_dispatch_busy |=> !host_dispatch_busy ||
    $stable(
      csr_route_move_limit
  ) && $stable(
      csr_route_bucket_budget
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    host_dispatch_busy |-> host_bucket_reads <= (BucketBudgetW + 1)'(csr_route_bucket_budget) ||
      host_bucket_reads <= (BucketBudgetW + 1)'(2));
  assert property (@(posedge clk) disable iff (!rst_n) lp_used_entries == route_csr_lp_routes);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind uaru_route_engine uaru_route_engine_sva u_route_engine_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .host_route_cmd_valid      (host_route_cmd_valid),
    .route_host_cmd_ready      (route_host_cmd_ready),
    .route_host_done_valid     (route_host_done_valid),
    .walk_fabric_req_valid     (walk_fabric_req_valid),
    .copy_fabric_req_valid     (copy_fabric_req_valid),
    .control_fabric_req_valid  (control_fabric_req_valid),
    .route_fabric_req_valid    (route_fabric_req_valid),
    .route_fabric_req          (route_fabric_req),
    .fabric_route_req_ready    (fabric_route_req_ready),
    .control_alloc_req_valid   (control_alloc_req_valid),
    .control_alloc_free_valid  (control_alloc_free_valid),
    .control_reclaim_push_valid(control_reclaim_push_valid),
    .reclaim_alloc_free_valid  (reclaim_alloc_free_valid),
    .alloc_reclaim_free_ready  (alloc_reclaim_free_ready),
    .copy_control_done         (copy_control_done),
    .copy_control_error        (copy_control_error),
    .control_busy              (control_busy),
    .update_intake_pending     (update_intake_pending),
    .copy_fifo_fill            (u_copy.fifo_fill_q),
    .copy_credit_used          (u_copy.credit_used_q),
    .host_fabric_req_valid     (host_fabric_req_valid),
    .lp_fabric_req_valid       (lp_fabric_req_valid),
    .host_dispatch_busy        (host_dispatch_busy),
    .lp_dispatch_busy          (lp_dispatch_busy),
    .host_dispatch_done        (host_dispatch_done),
    .lp_dispatch_done          (lp_dispatch_done),
    .host_outstanding          (u_host.outstanding_q),
    .lp_outstanding            (u_lp.outstanding_q),
    .host_bucket_reads         (u_host.reads_q),
    .csr_route_move_limit      (csr_route_move_limit),
    .csr_route_bucket_budget   (csr_route_bucket_budget),
    .lp_used_entries           (32'($countones(u_lp.used_q))),
    .route_csr_lp_routes       (route_csr_lp_routes)
);
