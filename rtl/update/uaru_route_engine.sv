// Route update engine: one ROUTE_ADD, ROUTE_DEL or ROUTE_MOD at a time by copy-on-write.
module uaru_route_engine
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         host_route_cmd_valid,
    input  cmd_t                         host_route_cmd,
    output logic                         route_host_cmd_ready,
    output logic                         route_host_done_valid,
    output cmd_status_e                  route_host_done_status,
    output logic                         route_fabric_req_valid,
    output maint_req_t                   route_fabric_req,
    input  logic                         fabric_route_req_ready,
    input  maint_perf_t                  fabric_req_perf,
    input  maint_rsp_t                   fabric_req_rsp,
    input  logic        [BubbleSeqW-1:0] fabric_req_retired_seq,
    input  logic                         fabric_init_done,
    output logic                         update_fabric_ready,
    output logic                         update_intake_pending,
    input  logic        [           3:0] csr_route_move_limit,
    input  logic        [           7:0] csr_route_bucket_budget,
    output logic        [          31:0] route_csr_alloc_free   [NumAllocator],
    output logic        [          31:0] route_csr_host_routes,
    output logic        [          31:0] route_csr_lp_routes,
    output logic        [          31:0] route_csr_cuckoo_moves
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic control_walk_start;
  family_e control_walk_family;
  logic [VrfW-1:0] control_walk_vrf;
  logic [AddrW-1:0] control_walk_addr;
  logic [LevelW-1:0] control_walk_target;
  logic walk_control_done;
  logic walk_control_error;
  logic [LevelW-1:0] walk_control_depth;
  trie_root_t walk_control_root;
  trie_node_t walk_control_node[NumTrieLevel];
  logic [ChildBaseW-1:0] walk_control_word[NumTrieLevel];

  logic control_copy_start;
  copy_cmd_t control_copy_cmd;
  logic copy_control_done;
  logic copy_control_error;

  logic walk_fabric_req_valid;
  maint_req_t walk_fabric_req;
  logic copy_fabric_req_valid;
  maint_req_t copy_fabric_req;
  logic control_fabric_req_valid;
  maint_req_t control_fabric_req;

  logic control_alloc_req_valid;
  logic [BankW-1:0] control_alloc_req_bank;
  logic [BlockOrderW-1:0] control_alloc_req_order;
  logic control_alloc_req_reserve;
  logic alloc_control_req_ready;
  logic alloc_control_rsp_valid;
  logic alloc_control_rsp_ok;
  logic [BlockAddrW-1:0] alloc_control_rsp_addr;
  logic control_alloc_free_valid;
  block_t control_alloc_free;
  logic alloc_control_free_ready;

  logic control_reclaim_push_valid;
  block_t control_reclaim_push;
  logic [BubbleSeqW-1:0] control_reclaim_push_seq;
  logic reclaim_control_push_ready;
  logic reclaim_control_not_empty;
  logic control_busy;
  logic engine_init_done;

  logic dispatch_control_cmd_valid;
  cmd_t dispatch_control_cmd;
  logic control_dispatch_cmd_ready;
  logic control_dispatch_done_valid;
  cmd_status_e control_dispatch_done_status;
  route_cmd_t dispatch_table_cmd;
  logic dispatch_host_start;
  logic host_dispatch_done;
  cmd_status_e host_dispatch_status;
  logic host_dispatch_busy;
  logic dispatch_lp_start;
  logic lp_dispatch_done;
  cmd_status_e lp_dispatch_status;
  logic lp_dispatch_busy;
  logic dispatch_busy;
  logic host_fabric_req_valid;
  maint_req_t host_fabric_req;
  logic lp_fabric_req_valid;
  maint_req_t lp_fabric_req;

  logic reclaim_alloc_free_valid;
  logic alloc_reclaim_free_ready;
  logic [BankW-1:0] reclaim_alloc_free_bank;
  logic [BlockAddrW-1:0] reclaim_alloc_free_addr;
  logic [BlockOrderW-1:0] reclaim_alloc_free_order;

  logic engine_alloc_req_valid[NumAllocator];
  logic alloc_engine_req_ready[NumAllocator];
  logic alloc_engine_rsp_valid[NumAllocator];
  logic alloc_engine_rsp_ok[NumAllocator];
  logic [BlockAddrW-1:0] alloc_engine_rsp_addr[NumAllocator];
  logic engine_alloc_free_valid[NumAllocator];
  logic alloc_engine_free_ready[NumAllocator];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BlockAddrW-1:0] engine_alloc_free_addr;  // upper bits unused by the smaller banks
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BlockOrderW-1:0] engine_alloc_free_order;
  logic [NumAllocator-1:0] alloc_engine_ready;

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  uaru_route_dispatch u_dispatch (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .host_route_cmd_valid        (host_route_cmd_valid),
      .host_route_cmd              (host_route_cmd),
      .route_host_cmd_ready        (route_host_cmd_ready),
      .route_host_done_valid       (route_host_done_valid),
      .route_host_done_status      (route_host_done_status),
      .dispatch_control_cmd_valid  (dispatch_control_cmd_valid),
      .dispatch_control_cmd        (dispatch_control_cmd),
      .control_dispatch_cmd_ready  (control_dispatch_cmd_ready),
      .control_dispatch_done_valid (control_dispatch_done_valid),
      .control_dispatch_done_status(control_dispatch_done_status),
      .dispatch_table_cmd          (dispatch_table_cmd),
      .dispatch_host_start         (dispatch_host_start),
      .host_dispatch_done          (host_dispatch_done),
      .host_dispatch_status        (host_dispatch_status),
      .dispatch_lp_start           (dispatch_lp_start),
      .lp_dispatch_done            (lp_dispatch_done),
      .lp_dispatch_status          (lp_dispatch_status),
      .dispatch_busy               (dispatch_busy)
  );

  // ---------------------------------------------------------------------------
  // HOST TABLE AND LONG-PREFIX ENGINES
  // ---------------------------------------------------------------------------
  uaru_route_host u_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dispatch_host_start   (dispatch_host_start),
      .dispatch_host_cmd     (dispatch_table_cmd),
      .host_dispatch_done    (host_dispatch_done),
      .host_dispatch_status  (host_dispatch_status),
      .host_dispatch_busy    (host_dispatch_busy),
      .host_fabric_req_valid (host_fabric_req_valid),
      .host_fabric_req       (host_fabric_req),
      .fabric_host_req_ready (fabric_route_req_ready),
      .fabric_req_perf       (fabric_req_perf),
      .fabric_req_rsp        (fabric_req_rsp),
      .csr_host_move_limit   (csr_route_move_limit),
      .csr_host_bucket_budget(csr_route_bucket_budget),
      .host_csr_routes       (route_csr_host_routes),
      .host_csr_moves        (route_csr_cuckoo_moves)
  );

  uaru_route_lp u_lp (
      .clk                (clk),
      .rst_n              (rst_n),
      .dispatch_lp_start  (dispatch_lp_start),
      .dispatch_lp_cmd    (dispatch_table_cmd),
      .lp_dispatch_done   (lp_dispatch_done),
      .lp_dispatch_status (lp_dispatch_status),
      .lp_dispatch_busy   (lp_dispatch_busy),
      .lp_fabric_req_valid(lp_fabric_req_valid),
      .lp_fabric_req      (lp_fabric_req),
      .fabric_lp_req_ready(fabric_route_req_ready),
      .fabric_req_perf    (fabric_req_perf),
      .fabric_req_rsp     (fabric_req_rsp),
      .lp_csr_routes      (route_csr_lp_routes)
  );

  // ---------------------------------------------------------------------------
  // TRIE COMMANDS
  // ---------------------------------------------------------------------------
  uaru_route_control u_control (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .host_route_cmd_valid      (dispatch_control_cmd_valid),
      .host_route_cmd            (dispatch_control_cmd),
      .route_host_cmd_ready      (control_dispatch_cmd_ready),
      .route_host_done_valid     (control_dispatch_done_valid),
      .route_host_done_status    (control_dispatch_done_status),
      .fabric_init_done          (engine_init_done),
      .control_fabric_req_valid  (control_fabric_req_valid),
      .control_fabric_req        (control_fabric_req),
      .fabric_control_req_ready  (fabric_route_req_ready),
      .fabric_req_perf           (fabric_req_perf),
      .fabric_req_rsp            (fabric_req_rsp),
      .control_walk_start        (control_walk_start),
      .control_walk_family       (control_walk_family),
      .control_walk_vrf          (control_walk_vrf),
      .control_walk_addr         (control_walk_addr),
      .control_walk_target       (control_walk_target),
      .walk_control_done         (walk_control_done),
      .walk_control_error        (walk_control_error),
      .walk_control_depth        (walk_control_depth),
      .walk_control_root         (walk_control_root),
      .walk_control_node         (walk_control_node),
      .walk_control_word         (walk_control_word),
      .control_copy_start        (control_copy_start),
      .control_copy_cmd          (control_copy_cmd),
      .copy_control_done         (copy_control_done),
      .copy_control_error        (copy_control_error),
      .control_alloc_req_valid   (control_alloc_req_valid),
      .control_alloc_req_bank    (control_alloc_req_bank),
      .control_alloc_req_order   (control_alloc_req_order),
      .control_alloc_req_reserve (control_alloc_req_reserve),
      .alloc_control_req_ready   (alloc_control_req_ready),
      .alloc_control_rsp_valid   (alloc_control_rsp_valid),
      .alloc_control_rsp_ok      (alloc_control_rsp_ok),
      .alloc_control_rsp_addr    (alloc_control_rsp_addr),
      .control_alloc_free_valid  (control_alloc_free_valid),
      .control_alloc_free        (control_alloc_free),
      .alloc_control_free_ready  (alloc_control_free_ready),
      .control_reclaim_push_valid(control_reclaim_push_valid),
      .control_reclaim_push      (control_reclaim_push),
      .control_reclaim_push_seq  (control_reclaim_push_seq),
      .reclaim_control_push_ready(reclaim_control_push_ready),
      .reclaim_control_not_empty (reclaim_control_not_empty),
      .control_busy              (control_busy)
  );

  uaru_route_walk u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .control_walk_start   (control_walk_start),
      .control_walk_family  (control_walk_family),
      .control_walk_vrf     (control_walk_vrf),
      .control_walk_addr    (control_walk_addr),
      .control_walk_target  (control_walk_target),
      .walk_control_done    (walk_control_done),
      .walk_control_error   (walk_control_error),
      .walk_control_depth   (walk_control_depth),
      .walk_control_root    (walk_control_root),
      .walk_control_node    (walk_control_node),
      .walk_control_word    (walk_control_word),
      .walk_fabric_req_valid(walk_fabric_req_valid),
      .walk_fabric_req      (walk_fabric_req),
      .fabric_walk_req_ready(fabric_route_req_ready),
      .fabric_req_rsp       (fabric_req_rsp)
  );

  uaru_route_copy u_copy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .control_copy_start   (control_copy_start),
      .control_copy_cmd     (control_copy_cmd),
      .copy_control_done    (copy_control_done),
      .copy_control_error   (copy_control_error),
      .copy_fabric_req_valid(copy_fabric_req_valid),
      .copy_fabric_req      (copy_fabric_req),
      .fabric_copy_req_ready(fabric_route_req_ready),
      .fabric_req_rsp       (fabric_req_rsp)
  );

  // ---------------------------------------------------------------------------
  // REQUEST MERGE
  // ---------------------------------------------------------------------------
  // One command runs at a time and keeps at most one of the request registers
  // loaded, so the merge is a plain select.
  always_comb begin
    route_fabric_req_valid = walk_fabric_req_valid || copy_fabric_req_valid ||
        control_fabric_req_valid || host_fabric_req_valid || lp_fabric_req_valid;
    route_fabric_req = '0;
    if (walk_fabric_req_valid) route_fabric_req = walk_fabric_req;
    else if (copy_fabric_req_valid) route_fabric_req = copy_fabric_req;
    else if (control_fabric_req_valid) route_fabric_req = control_fabric_req;
    else if (host_fabric_req_valid) route_fabric_req = host_fabric_req;
    else if (lp_fabric_req_valid) route_fabric_req = lp_fabric_req;
  end

  // ---------------------------------------------------------------------------
  // ALLOCATORS
  // ---------------------------------------------------------------------------
  // Blocks of an aborted insert go back first, and the reclaim queue has the
  // free ports otherwise.
  assign engine_alloc_free_addr = control_alloc_free_valid ? control_alloc_free.addr :
      reclaim_alloc_free_addr;
  assign engine_alloc_free_order = control_alloc_free_valid ? control_alloc_free.order :
      reclaim_alloc_free_order;

  for (genvar i = 0; i < NumAllocator; i++) begin : g_alloc
    localparam int unsigned Depth = bank_depth(i);
    localparam int unsigned BankAddrW = $clog2(Depth);
    logic [BankAddrW-1:0] rsp_addr;

    assign engine_alloc_req_valid[i] = control_alloc_req_valid &&
        (control_alloc_req_bank == BankW'(i));
    assign engine_alloc_free_valid[i] = control_alloc_free_valid ?
        (control_alloc_free.bank == BankW'(i)) :
        (reclaim_alloc_free_valid && reclaim_alloc_free_bank == BankW'(i));
    assign alloc_engine_rsp_addr[i] = BlockAddrW'(rsp_addr);

    uaru_buddy_alloc #(
        .Depth(Depth)
    ) u_alloc (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .alloc_engine_ready      (alloc_engine_ready[i]),
        .engine_alloc_req_valid  (engine_alloc_req_valid[i]),
        .alloc_engine_req_ready  (alloc_engine_req_ready[i]),
        .engine_alloc_req_order  (control_alloc_req_order),
        .engine_alloc_req_reserve(control_alloc_req_reserve),
        .alloc_engine_rsp_valid  (alloc_engine_rsp_valid[i]),
        .alloc_engine_rsp_ok     (alloc_engine_rsp_ok[i]),
        .alloc_engine_rsp_addr   (rsp_addr),
        .engine_alloc_free_valid (engine_alloc_free_valid[i]),
        .alloc_engine_free_ready (alloc_engine_free_ready[i]),
        .engine_alloc_free_addr  (engine_alloc_free_addr[BankAddrW-1:0]),
        .engine_alloc_free_order (engine_alloc_free_order),
        .alloc_csr_free_words    (route_csr_alloc_free[i])
    );
  end

  always_comb begin
    alloc_control_req_ready = 1'b0;
    alloc_control_free_ready = 1'b0;
    alloc_reclaim_free_ready = 1'b0;
    alloc_control_rsp_valid = 1'b0;
    alloc_control_rsp_ok = 1'b0;
    alloc_control_rsp_addr = '0;
    for (int i = 0; i < NumAllocator; i++) begin
      if (control_alloc_req_bank == BankW'(i)) alloc_control_req_ready = alloc_engine_req_ready[i];
      if (control_alloc_free.bank == BankW'(i))
        alloc_control_free_ready = alloc_engine_free_ready[i];
      if (reclaim_alloc_free_bank == BankW'(i)) begin
        alloc_reclaim_free_ready = alloc_engine_free_ready[i] && !control_alloc_free_valid;
      end
      if (alloc_engine_rsp_valid[i]) begin
        alloc_control_rsp_valid = 1'b1;
        alloc_control_rsp_ok = alloc_engine_rsp_ok[i];
        alloc_control_rsp_addr = alloc_engine_rsp_addr[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RECLAIM QUEUE
  // ---------------------------------------------------------------------------
  uaru_reclaim_queue #(
      .Depth(ReclaimDepth)
  ) u_reclaim (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .engine_reclaim_push_valid (control_reclaim_push_valid),
      .reclaim_engine_push_ready (reclaim_control_push_ready),
      .engine_reclaim_push_bank  (control_reclaim_push.bank),
      .engine_reclaim_push_addr  (control_reclaim_push.addr),
      .engine_reclaim_push_order (control_reclaim_push.order),
      .engine_reclaim_push_seq   (control_reclaim_push_seq),
      .fabric_reclaim_retired_seq(fabric_req_retired_seq),
      .reclaim_alloc_free_valid  (reclaim_alloc_free_valid),
      .alloc_reclaim_free_ready  (alloc_reclaim_free_ready),
      .reclaim_alloc_free_bank   (reclaim_alloc_free_bank),
      .reclaim_alloc_free_addr   (reclaim_alloc_free_addr),
      .reclaim_alloc_free_order  (reclaim_alloc_free_order),
      .reclaim_engine_not_empty  (reclaim_control_not_empty)
  );

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  assign update_fabric_ready = &alloc_engine_ready;

  // The allocators restart with the engine, so commands also wait for them.
  assign engine_init_done = fabric_init_done && update_fabric_ready;
  assign update_intake_pending = dispatch_busy || control_busy || host_dispatch_busy ||
      lp_dispatch_busy || reclaim_control_not_empty;

endmodule
