// Long-prefix table insert, delete and modify over a free-entry bitmap and the golden copy.
module uaru_route_lp
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               dispatch_lp_start,
    input  route_cmd_t         dispatch_lp_cmd,
    output logic               lp_dispatch_done,
    output cmd_status_e        lp_dispatch_status,
    output logic               lp_dispatch_busy,
    output logic               lp_fabric_req_valid,
    output maint_req_t         lp_fabric_req,
    input  logic               fabric_lp_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t        fabric_req_perf,      // valid and requester only
    input  maint_rsp_t         fabric_req_rsp,       // data, address, valid, requester and error
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [31:0] lp_csr_routes
);

  localparam int unsigned OutstandingW = 4;
  localparam int unsigned ProbeCountW = LongPrefixIdxW + 1;

  typedef enum logic [3:0] {
    LP_IDLE,
    LP_PROBE,
    LP_DECIDE,
    LP_FIRST_WRITE,
    LP_SECOND_WRITE,
    LP_FINISH
  } lp_state_e;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  lp_state_e state_q;
  cmd_status_e status_q;
  opcode_e opcode_q;
  /* verilator lint_off UNUSEDSIGNAL */
  route_cmd_t cmd_q;  // always IPv6, the opcode held apart
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LongPrefixEntries-1:0] used_q;  // entries holding a route
  logic [LongPrefixEntries-1:0] remaining_q;  // used entries not yet probed
  logic [ProbeCountW-1:0] probes_posted_q;
  logic [ProbeCountW-1:0] probes_answered_q;
  logic found_q;
  logic uncorr_q;
  logic [LongPrefixIdxW-1:0] index_q;  // entry written by this command
  lp_entry_t entry_q;  // the new entry, or zero for a delete
  logic [OutstandingW-1:0] outstanding_q;

  logic rsp_hit;
  logic rsp_valid_q;  // response register, ahead of the key compare
  logic rsp_uncorr_q;
  logic [LongPrefixIdxW-1:0] rsp_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  lp_entry_t rsp_entry_q;  // the route result is not compared
  /* verilator lint_on UNUSEDSIGNAL */
  logic perf_hit;
  logic req_free;
  logic req_accepted;
  logic probe_stop;
  logic probe_post;
  logic [LongPrefixIdxW-1:0] probe_index;
  logic free_any;
  logic [LongPrefixIdxW-1:0] free_index;
  logic rsp_match;

  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE) &&
      (state_q == LP_PROBE);
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_ROUTE) &&
      (state_q != LP_IDLE);
  assign req_free = !lp_fabric_req_valid || fabric_lp_req_ready;
  assign req_accepted = lp_fabric_req_valid && fabric_lp_req_ready;
  assign rsp_match = rsp_entry_q.valid && rsp_entry_q.vrf == cmd_q.vrf &&
      rsp_entry_q.length == cmd_q.length && rsp_entry_q.prefix == cmd_q.addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else if (rsp_hit || rsp_valid_q) rsp_valid_q <= rsp_hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_uncorr_q <= 1'b0;
      rsp_index_q  <= '0;
    end else if (rsp_hit) begin
      rsp_uncorr_q <= fabric_req_rsp.err_uncorr;
      rsp_index_q  <= LongPrefixIdxW'(fabric_req_rsp.addr);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_hit) rsp_entry_q <= lp_entry_t'(fabric_req_rsp.rdata[LongPrefixW-1:0]);
  end

  // ---------------------------------------------------------------------------
  // ENTRY PICK
  // ---------------------------------------------------------------------------
  always_comb begin
    probe_index = '0;
    free_any = 1'b0;
    free_index = '0;
    for (int i = LongPrefixEntries - 1; i >= 0; i--) begin
      if (remaining_q[i]) probe_index = LongPrefixIdxW'(i);
      if (!used_q[i]) begin
        free_any   = 1'b1;
        free_index = LongPrefixIdxW'(i);
      end
    end
  end

  assign probe_stop = found_q || uncorr_q || (rsp_valid_q && (rsp_match || rsp_uncorr_q));
  assign probe_post = (state_q == LP_PROBE) && req_free && remaining_q != '0 && !probe_stop;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LP_IDLE;
      status_q <= ST_OK;
      lp_dispatch_done <= 1'b0;
      lp_fabric_req_valid <= 1'b0;
      used_q <= '0;
      remaining_q <= '0;
      probes_posted_q <= '0;
      probes_answered_q <= '0;
      found_q <= 1'b0;
      uncorr_q <= 1'b0;
      lp_csr_routes <= '0;
    end else begin
      lp_dispatch_done <= 1'b0;
      if (req_accepted) lp_fabric_req_valid <= 1'b0;
      unique case (state_q)
        LP_IDLE: begin
          if (dispatch_lp_start) begin
            status_q <= ST_OK;
            remaining_q <= used_q;
            probes_posted_q <= '0;
            probes_answered_q <= '0;
            found_q <= 1'b0;
            uncorr_q <= 1'b0;
            state_q <= LP_PROBE;
          end
        end

        // Golden copy reads of the used entries, stopped by the first match
        LP_PROBE: begin
          if (probe_post) begin
            lp_fabric_req_valid <= 1'b1;
            remaining_q[probe_index] <= 1'b0;
            probes_posted_q <= probes_posted_q + 1'b1;
          end
          if (rsp_valid_q) begin
            probes_answered_q <= probes_answered_q + 1'b1;
            // Reads posted past the match are answered too, and their errors ignored
            if (rsp_uncorr_q && !found_q) uncorr_q <= 1'b1;
            else if (rsp_match && !found_q) found_q <= 1'b1;
          end
          if ((remaining_q == '0 || probe_stop) && !probe_post && !lp_fabric_req_valid &&
              probes_posted_q == probes_answered_q + ProbeCountW'(rsp_valid_q)) begin
            state_q <= LP_DECIDE;
          end
        end

        LP_DECIDE: begin
          if (uncorr_q) begin
            status_q <= ST_ECC_ERROR;
            state_q  <= LP_FINISH;
          end else if (opcode_q == OP_ROUTE_ADD) begin
            if (found_q) begin
              status_q <= ST_EXISTS;
              state_q  <= LP_FINISH;
            end else if (!free_any) begin
              status_q <= ST_TABLE_FULL;
              state_q  <= LP_FINISH;
            end else begin
              state_q <= LP_FIRST_WRITE;
            end
          end else if (!found_q) begin
            status_q <= ST_NOT_FOUND;
            state_q  <= LP_FINISH;
          end else begin
            state_q <= LP_FIRST_WRITE;
          end
        end

        LP_FIRST_WRITE: begin
          if (req_free) begin
            lp_fabric_req_valid <= 1'b1;
            state_q <= LP_SECOND_WRITE;
          end
        end

        LP_SECOND_WRITE: begin
          if (req_free) begin
            lp_fabric_req_valid <= 1'b1;
            state_q <= LP_FINISH;
            if (opcode_q == OP_ROUTE_ADD) begin
              used_q[index_q] <= 1'b1;
              lp_csr_routes   <= lp_csr_routes + 32'd1;
            end
            if (opcode_q == OP_ROUTE_DEL) begin
              used_q[index_q] <= 1'b0;
              lp_csr_routes   <= lp_csr_routes - 32'd1;
            end
          end
        end

        LP_FINISH: begin
          if (!lp_fabric_req_valid && outstanding_q == '0) begin
            lp_dispatch_done <= 1'b1;
            state_q <= LP_IDLE;
          end
        end

        default: state_q <= LP_IDLE;
      endcase
    end
  end

  // OUTSTANDING ACCESSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (req_accepted || perf_hit) begin
      outstanding_q <= outstanding_q + OutstandingW'(req_accepted) - OutstandingW'(perf_hit);
    end
  end

  // COMMAND AND ENTRY INDEX
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_q <= OP_ROUTE_ADD;
      index_q  <= '0;
    end else begin
      if (state_q == LP_IDLE && dispatch_lp_start) opcode_q <= dispatch_lp_cmd.opcode;
      if (state_q == LP_PROBE && rsp_valid_q && rsp_match && !rsp_uncorr_q && !found_q) begin
        index_q <= rsp_index_q;
      end
      if (state_q == LP_DECIDE && opcode_q == OP_ROUTE_ADD) index_q <= free_index;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == LP_IDLE && dispatch_lp_start) cmd_q <= dispatch_lp_cmd;
    if (state_q == LP_DECIDE) begin
      entry_q <= '0;
      if (opcode_q != OP_ROUTE_DEL) begin
        entry_q.valid  <= 1'b1;
        entry_q.vrf    <= cmd_q.vrf;
        entry_q.length <= cmd_q.length;
        entry_q.result <= cmd_q.result;
        entry_q.prefix <= cmd_q.addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  // The golden copy is written before the compare array entry, which commits,
  // for every opcode. The long-prefix unit voids a repair write that meets
  // the entry between the two, so a repair neither shows the change early nor
  // brings back an old route.
  always_ff @(posedge clk) begin
    if (probe_post) begin
      lp_fabric_req <= '0;
      lp_fabric_req.requester <= REQ_ROUTE;
      lp_fabric_req.mem <= MEM_LP_GOLDEN;
      lp_fabric_req.addr <= MaintAddrW'(probe_index);
    end else if ((state_q == LP_FIRST_WRITE || state_q == LP_SECOND_WRITE) && req_free) begin
      lp_fabric_req <= '0;
      lp_fabric_req.requester <= REQ_ROUTE;
      lp_fabric_req.write <= 1'b1;
      lp_fabric_req.addr <= MaintAddrW'(index_q);
      lp_fabric_req.wdata <= MaintDataW'(entry_q);
      if (state_q == LP_FIRST_WRITE) begin
        lp_fabric_req.mem <= MEM_LP_GOLDEN;
      end else begin
        lp_fabric_req.mem <= MEM_LP_ARRAY;
        lp_fabric_req.commit <= 1'b1;
      end
    end
  end

  assign lp_dispatch_status = status_q;
  assign lp_dispatch_busy   = state_q != LP_IDLE;

endmodule
