// Executor of the ACL node, root, rule and switch commands.
module uaru_acl_cmd
  import uaru_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        host_acl_start,
    input  cmd_t                        host_acl_cmd,
    output logic                        acl_host_done,
    output cmd_status_e                 acl_host_status,
    output logic        [ CplDataW-1:0] acl_host_data,
    output logic                        acl_fabric_req_valid,
    output maint_req_t                  acl_fabric_req,
    input  logic                        fabric_acl_req_ready,
    // Only the requester and valid fields of the report are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t                 fabric_req_perf,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [AclTables-1:0] intake_acl_version
);

  typedef enum logic [2:0] {
    ACL_CMD_IDLE,
    ACL_CMD_CHECK,
    ACL_CMD_POST,
    ACL_CMD_PERFORM,
    ACL_CMD_DONE
  } acl_cmd_state_e;

  acl_cmd_state_e                 state_q;
  cmd_t                           cmd_q;
  maint_req_t                     check_req;
  logic                           check_bad;
  maint_req_t                     req_q;
  logic                           bad_q;
  logic                           switch_q;
  logic                           perf_hit;
  logic           [AclTableW-1:0] switch_table;
  logic           [ CplDataW-1:0] data_q;

  // COMMAND LATCH
  always_ff @(posedge clk) begin
    if (host_acl_start) cmd_q <= host_acl_cmd;
  end

  // FORMAT CHECKS
  uaru_acl_cmd_check u_check (
      .cmd      (cmd_q),
      .check_bad(check_bad),
      .check_req(check_req)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      bad_q <= 1'b0;
      switch_q <= 1'b0;
    end else if (state_q == ACL_CMD_CHECK) begin
      req_q <= check_req;
      bad_q <= check_bad;
      switch_q <= (cmd_q.opcode == OP_ACL_SWITCH);
    end
  end

  // SEQUENCE
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_ACL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACL_CMD_IDLE;
    end else begin
      unique case (state_q)
        ACL_CMD_IDLE: if (host_acl_start) state_q <= ACL_CMD_CHECK;
        ACL_CMD_CHECK: state_q <= check_bad ? ACL_CMD_DONE : ACL_CMD_POST;
        ACL_CMD_POST: if (fabric_acl_req_ready) state_q <= ACL_CMD_PERFORM;
        ACL_CMD_PERFORM: if (perf_hit) state_q <= ACL_CMD_DONE;
        ACL_CMD_DONE: state_q <= ACL_CMD_IDLE;
        default: state_q <= ACL_CMD_IDLE;
      endcase
    end
  end

  // SWITCH RESULT
  // The intake flips the bit in the cycle of the access, two cycles before the
  // report, so the vector already holds the new version here.
  assign switch_table = req_q.addr[AclTableW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (state_q == ACL_CMD_CHECK) begin
      data_q <= '0;
    end else if ((state_q == ACL_CMD_PERFORM) && perf_hit && switch_q) begin
      data_q <= CplDataW'(intake_acl_version[switch_table]);
    end
  end

  // OUTPUTS
  assign acl_fabric_req_valid = (state_q == ACL_CMD_POST);
  assign acl_fabric_req = req_q;
  assign acl_host_done = (state_q == ACL_CMD_DONE);
  assign acl_host_status = bad_q ? ST_BAD_COMMAND : ST_OK;
  assign acl_host_data = data_q;

endmodule
