// Host table and long-prefix table with the real maintenance arbiter, for the host and long-prefix tests.
// The testbench drives the key at stage 1, and three registers bring it to stage 4,
// so the banks see the slot before their access stage as in the top level.
module tb_hostlp
  import uaru_pkg::*;
  import uaru_trie_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  lookup_key_t  intake_route_key_s1,
    input  init_bus_t    fabric_ram_init,
    input  logic         tb_fabric_req_valid,
    input  maint_req_t   tb_fabric_req,
    output logic         fabric_tb_req_ready,
    output maint_perf_t  fabric_req_perf,
    output maint_rsp_t   fabric_req_rsp,
    output logic         fabric_intake_queue_busy,
    output logic         repair_fabric_req_valid,
    output maint_req_t   repair_fabric_req,
    output logic         fabric_repair_req_ready,
    output logic         repair_intake_pending,
    output ecc_event_t   hostlp_fabric_ecc       [HostLpEccPorts],
    output slot_t        tb_result_slot,
    output logic         host_result_valid,
    output table_match_t host_result_match,
    output logic         lp_result_valid,
    output table_match_t lp_result_match
);

  logic        [NumRequester-1:0] req_fabric_valid;
  maint_req_t                     req_fabric_req         [NumRequester];
  logic        [NumRequester-1:0] fabric_req_ready;
  maint_head_t                    fabric_ram_head;
  maint_done_t                    host_fabric_done;
  maint_rsp_t                     host_fabric_rsp;
  maint_done_t                    lp_fabric_done;
  maint_rsp_t                     lp_fabric_rsp;
  maint_done_t                    ram_fabric_done;
  maint_rsp_t                     ram_fabric_rsp;
  // Retirement is not needed by these tests
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  BubbleSeqW-1:0] fabric_req_retired_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    req_fabric_valid = '0;
    for (int i = 0; i < NumRequester; i++) req_fabric_req[i] = '0;
    req_fabric_valid[REQ_ROUTE]  = tb_fabric_req_valid;
    req_fabric_req[REQ_ROUTE]    = tb_fabric_req;
    req_fabric_valid[REQ_REPAIR] = repair_fabric_req_valid;
    req_fabric_req[REQ_REPAIR]   = repair_fabric_req;
  end

  // STAGE 1 TO 4
  lookup_key_t key_q[1:StageIntakeOut];
  lookup_key_t intake_route_key_s4;

  assign key_q[1] = intake_route_key_s1;
  assign intake_route_key_s4 = key_q[StageIntakeOut];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 2; s <= StageIntakeOut; s++) key_q[s] <= '0;
    end else begin
      for (int s = 2; s <= StageIntakeOut; s++) key_q[s] <= key_q[s-1];
    end
  end

  // The arbiter's taps count stages from stage 1, and the retire tap is that slot
  // StageRetire - 1 cycles on. The route result stage is on the same line.
  slot_t retire_slot_q[StageRetire];

  assign retire_slot_q[1] = intake_route_key_s1.slot;
  assign tb_result_slot   = retire_slot_q[StageRouteResult];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 2; s < StageRetire; s++) retire_slot_q[s] <= '0;
    end else begin
      for (int s = 2; s < StageRetire; s++) retire_slot_q[s] <= retire_slot_q[s-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_slot_q[0] <= '0;
    else retire_slot_q[0] <= retire_slot_q[StageRetire-1];
  end

  assign fabric_tb_req_ready = fabric_req_ready[REQ_ROUTE];
  assign fabric_repair_req_ready = fabric_req_ready[REQ_REPAIR];
  assign ram_fabric_done = host_fabric_done | lp_fabric_done;
  assign ram_fabric_rsp = host_fabric_rsp | lp_fabric_rsp;

  uaru_maint_arbiter u_arbiter (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .req_fabric_valid         (req_fabric_valid),
      .req_fabric_req           (req_fabric_req),
      .fabric_req_ready         (fabric_req_ready),
      .fabric_req_perf          (fabric_req_perf),
      .fabric_req_rsp           (fabric_req_rsp),
      .fabric_req_retired_seq   (fabric_req_retired_seq),
      .fabric_intake_queue_busy (fabric_intake_queue_busy),
      .fabric_ram_head          (fabric_ram_head),
      .ram_fabric_done          (ram_fabric_done),
      .ram_fabric_rsp           (ram_fabric_rsp),
      .intake_fabric_slot_s1    (intake_route_key_s1.slot),
      .output_fabric_slot_retire(retire_slot_q[0])
  );

  uaru_host_table u_host_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .intake_host_key_s4   (intake_route_key_s4),
      .fabric_ram_head      (fabric_ram_head),
      .fabric_ram_init      (fabric_ram_init),
      .host_fabric_done     (host_fabric_done),
      .host_fabric_rsp      (host_fabric_rsp),
      .host_fabric_ecc      (hostlp_fabric_ecc[0:HostBanks-1]),
      .host_result_valid_s39(host_result_valid),
      .host_result_match_s39(host_result_match)
  );

  uaru_long_prefix u_long_prefix (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .intake_lp_key_s4       (intake_route_key_s4),
      .fabric_ram_head        (fabric_ram_head),
      .fabric_ram_init        (fabric_ram_init),
      .lp_fabric_done         (lp_fabric_done),
      .lp_fabric_rsp          (lp_fabric_rsp),
      .lp_fabric_ecc          (hostlp_fabric_ecc[HostBanks:HostBanks+1]),
      .repair_fabric_req_valid(repair_fabric_req_valid),
      .repair_fabric_req      (repair_fabric_req),
      .fabric_repair_req_ready(fabric_req_ready[REQ_REPAIR]),
      .fabric_req_perf        (fabric_req_perf),
      .fabric_req_rsp         (fabric_req_rsp),
      .repair_intake_pending  (repair_intake_pending),
      .lp_result_valid_s39    (lp_result_valid),
      .lp_result_match_s39    (lp_result_match)
  );

endmodule
