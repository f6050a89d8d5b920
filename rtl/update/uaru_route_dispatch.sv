// Checks a route command and hands it to the trie, host table or long-prefix engine.
module uaru_route_dispatch
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        host_route_cmd_valid,
    input  cmd_t        host_route_cmd,
    output logic        route_host_cmd_ready,
    output logic        route_host_done_valid,
    output cmd_status_e route_host_done_status,
    // trie engine
    output logic        dispatch_control_cmd_valid,
    output cmd_t        dispatch_control_cmd,
    input  logic        control_dispatch_cmd_ready,
    input  logic        control_dispatch_done_valid,
    input  cmd_status_e control_dispatch_done_status,
    // host table and long-prefix engines
    output route_cmd_t  dispatch_table_cmd,
    output logic        dispatch_host_start,
    input  logic        host_dispatch_done,
    input  cmd_status_e host_dispatch_status,
    output logic        dispatch_lp_start,
    input  logic        lp_dispatch_done,
    input  cmd_status_e lp_dispatch_status,
    output logic        dispatch_busy
);

  typedef enum logic [2:0] {
    DISPATCH_IDLE,
    DISPATCH_CHECK,
    DISPATCH_TRIE,
    DISPATCH_WAIT,
    DISPATCH_BAD
  } dispatch_state_e;

  dispatch_state_e state_q;
  cmd_t cmd_q;
  logic bad_done_q;
  logic cmd_bad_q;
  logic to_host_q;
  logic to_lp_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_route_t route_cmd;  // reserved fields unused
  cmd_route_t new_route;  // reserved fields unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic opcode_bad;
  logic length_bad;
  logic result_bad;
  logic to_host;
  logic to_lp;
  logic [AddrW-1:0] prefix_mask;

  assign route_cmd = cmd_route_t'(cmd_q.payload);
  assign new_route = cmd_route_t'(host_route_cmd.payload);

  // ---------------------------------------------------------------------------
  // CHECKS AND TARGET
  // ---------------------------------------------------------------------------
  // The checks decode the command as it is taken, so the state machine reads
  // reset flags rather than the unreset command word.
  // A delete ignores the route result, so only adds and modifies check it.
  assign opcode_bad = host_route_cmd.opcode != OP_ROUTE_ADD &&
      host_route_cmd.opcode != OP_ROUTE_DEL && host_route_cmd.opcode != OP_ROUTE_MOD;
  assign length_bad = (new_route.family == FAMILY_IPV4 && new_route.length > PrefixLenW'(Ipv4W)) ||
      (new_route.family == FAMILY_IPV6 && new_route.length > PrefixLenW'(AddrW));
  assign result_bad = host_route_cmd.opcode != OP_ROUTE_DEL && !route_res_valid(new_route.result);

  assign to_host = (new_route.family == FAMILY_IPV4 && new_route.length == PrefixLenW'(Ipv4W)) ||
      (new_route.family == FAMILY_IPV6 && new_route.length == PrefixLenW'(AddrW));
  assign to_lp = new_route.family == FAMILY_IPV6 &&
      new_route.length > PrefixLenW'(TrieMaxLength) && new_route.length < PrefixLenW'(AddrW);

  // Bits beyond the length are cleared, and an IPv4 address keeps bits 31:0
  assign prefix_mask = ~({AddrW{1'b1}} >> route_cmd.length);

  always_comb begin
    dispatch_table_cmd = '0;
    dispatch_table_cmd.opcode = cmd_q.opcode;
    dispatch_table_cmd.family = route_cmd.family;
    dispatch_table_cmd.vrf = route_cmd.vrf;
    dispatch_table_cmd.length = route_cmd.length;
    dispatch_table_cmd.result = route_cmd.result;
    if (route_cmd.family == FAMILY_IPV4) begin
      dispatch_table_cmd.addr = AddrW'(route_cmd.prefix[Ipv4W-1:0]);
    end else begin
      dispatch_table_cmd.addr = route_cmd.prefix & prefix_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DISPATCH_IDLE;
      bad_done_q <= 1'b0;
    end else begin
      bad_done_q <= 1'b0;
      unique case (state_q)
        DISPATCH_IDLE: if (host_route_cmd_valid && route_host_cmd_ready) state_q <= DISPATCH_CHECK;

        DISPATCH_CHECK: begin
          if (cmd_bad_q) state_q <= DISPATCH_BAD;
          else if (to_host_q || to_lp_q) state_q <= DISPATCH_WAIT;
          else state_q <= DISPATCH_TRIE;
        end

        DISPATCH_TRIE: if (control_dispatch_cmd_ready) state_q <= DISPATCH_WAIT;

        DISPATCH_WAIT: begin
          if (control_dispatch_done_valid || host_dispatch_done || lp_dispatch_done) begin
            state_q <= DISPATCH_IDLE;
          end
        end

        DISPATCH_BAD: begin
          bad_done_q <= 1'b1;
          state_q <= DISPATCH_IDLE;
        end

        default: state_q <= DISPATCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_bad_q <= 1'b0;
      to_host_q <= 1'b0;
      to_lp_q   <= 1'b0;
    end else if (state_q == DISPATCH_IDLE && host_route_cmd_valid && route_host_cmd_ready) begin
      cmd_bad_q <= opcode_bad || length_bad || result_bad;
      to_host_q <= to_host;
      to_lp_q   <= to_lp;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DISPATCH_IDLE && host_route_cmd_valid && route_host_cmd_ready) begin
      cmd_q <= host_route_cmd;
    end
  end

  assign dispatch_host_start = (state_q == DISPATCH_CHECK) && !cmd_bad_q && to_host_q;
  assign dispatch_lp_start = (state_q == DISPATCH_CHECK) && !cmd_bad_q && to_lp_q;
  assign dispatch_control_cmd_valid = state_q == DISPATCH_TRIE;
  assign dispatch_control_cmd = cmd_q;

  // ---------------------------------------------------------------------------
  // DONE
  // ---------------------------------------------------------------------------
  // The engines run one at a time, so at most one done is up.
  always_comb begin
    route_host_done_valid = bad_done_q || control_dispatch_done_valid || host_dispatch_done ||
        lp_dispatch_done;
    route_host_done_status = ST_BAD_COMMAND;
    if (control_dispatch_done_valid) route_host_done_status = control_dispatch_done_status;
    if (host_dispatch_done) route_host_done_status = host_dispatch_status;
    if (lp_dispatch_done) route_host_done_status = lp_dispatch_status;
  end

  // The trie engine pushes its detached blocks after its done, and the next
  // command waits for that as well as for table init.
  assign route_host_cmd_ready = (state_q == DISPATCH_IDLE) && control_dispatch_cmd_ready;
  assign dispatch_busy = state_q != DISPATCH_IDLE;

endmodule
