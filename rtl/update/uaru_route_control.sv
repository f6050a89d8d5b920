// Sequences one trie route command: walk, plan, allocation, writes, commit and reclaim.
module uaru_route_control
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // host command
    input logic host_route_cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t host_route_cmd,  // tag and beats stay with the host
    /* verilator lint_on UNUSEDSIGNAL */
    output logic route_host_cmd_ready,
    output logic route_host_done_valid,
    output cmd_status_e route_host_done_status,
    input logic fabric_init_done,
    // fabric
    output logic control_fabric_req_valid,
    output maint_req_t control_fabric_req,
    input logic fabric_control_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_perf_t fabric_req_perf,  // the commit bubble seq only
    input maint_rsp_t fabric_req_rsp,  // data, valid, requester and error only
    /* verilator lint_on UNUSEDSIGNAL */
    // walk
    output logic control_walk_start,
    output family_e control_walk_family,
    output logic [VrfW-1:0] control_walk_vrf,
    output logic [AddrW-1:0] control_walk_addr,
    output logic [LevelW-1:0] control_walk_target,
    input logic walk_control_done,
    input logic walk_control_error,
    input logic [LevelW-1:0] walk_control_depth,
    input trie_root_t walk_control_root,
    input trie_node_t walk_control_node[NumTrieLevel],
    input logic [ChildBaseW-1:0] walk_control_word[NumTrieLevel],
    // copy
    output logic control_copy_start,
    output copy_cmd_t control_copy_cmd,
    input logic copy_control_done,
    input logic copy_control_error,
    // allocators
    output logic control_alloc_req_valid,
    output logic [BankW-1:0] control_alloc_req_bank,
    output logic [BlockOrderW-1:0] control_alloc_req_order,
    output logic control_alloc_req_reserve,
    input logic alloc_control_req_ready,
    input logic alloc_control_rsp_valid,
    input logic alloc_control_rsp_ok,
    input logic [BlockAddrW-1:0] alloc_control_rsp_addr,
    output logic control_alloc_free_valid,
    output block_t control_alloc_free,
    input logic alloc_control_free_ready,
    // reclaim queue
    output logic control_reclaim_push_valid,
    output block_t control_reclaim_push,
    output logic [BubbleSeqW-1:0] control_reclaim_push_seq,
    input logic reclaim_control_push_ready,
    input logic reclaim_control_not_empty,
    output logic control_busy
);


  ctrl_state_e state_q;
  cmd_status_e status_q;

  logic [ListIndexW-1:0] alloc_count_q;
  logic [ListIndexW-1:0] alloc_pos_q;
  logic [ListIndexW-1:0] free_pos_q;
  logic alloc_asked_q;
  logic alloc_retried_q;
  logic [ListIndexW-1:0] reclaim_count_q;
  logic [ListIndexW-1:0] reclaim_pos_q;

  logic [ListIndexW-1:0] fresh_pos_q;


  // PLAN OUTPUTS
  opcode_e opcode_q;
  family_e family_q;
  logic [VrfW-1:0] vrf_q;
  logic [PrefixLenW-1:0] length_q;
  route_res_t result_q;
  logic [AddrW-1:0] addr_q;
  logic [LevelW-1:0] target_q;
  logic [LevelW-1:0] depth_q;
  logic present;
  logic plan_child_q;
  logic node_kept;
  logic [RankW-1:0] count_q;
  logic copy_needed_q;
  logic fresh_needed_q;
  logic [LevelW-1:0] fresh_level;
  trie_node_t fresh_node;
  logic [BlockAddrW-1:0] fresh_addr;
  block_t alloc_list_q[MaxBlockList];
  logic alloc_reserve_q;
  block_t reclaim_list_q[MaxBlockList];
  logic [BubbleSeqW-1:0] commit_seq_q;
  copy_cmd_t copy_cmd_q;
  mem_id_e commit_mem_q;
  logic [BlockAddrW-1:0] commit_addr_q;
  trie_root_t commit_data_q;
  logic rsp_hit;
  logic req_free;
  logic req_accepted;

  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE);
  assign req_free = !control_fabric_req_valid || fabric_control_req_ready;
  assign req_accepted = control_fabric_req_valid && fabric_control_req_ready;

  // ---------------------------------------------------------------------------
  // PLAN
  // ---------------------------------------------------------------------------
  uaru_route_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .control_plan_state(state_q),
      .control_plan_accept(state_q == CTRL_IDLE && host_route_cmd_valid && route_host_cmd_ready),
      .host_route_cmd(host_route_cmd),
      .control_plan_alloc_pos(alloc_pos_q),
      .control_plan_reclaim_count(reclaim_count_q),
      .control_plan_fresh_pos(fresh_pos_q),
      .control_plan_rsp_hit(rsp_hit),
      .walk_control_done(walk_control_done),
      .walk_control_depth(walk_control_depth),
      .walk_control_root(walk_control_root),
      .walk_control_node(walk_control_node),
      .walk_control_word(walk_control_word),
      .alloc_control_rsp_valid(alloc_control_rsp_valid),
      .alloc_control_rsp_ok(alloc_control_rsp_ok),
      .alloc_control_rsp_addr(alloc_control_rsp_addr),
      .fabric_req_perf(fabric_req_perf),
      .fabric_req_rsp(fabric_req_rsp),
      .plan_control_opcode(opcode_q),
      .plan_control_family(family_q),
      .plan_control_vrf(vrf_q),
      .plan_control_length(length_q),
      .plan_control_result(result_q),
      .plan_control_addr(addr_q),
      .plan_control_target(target_q),
      .plan_control_depth(depth_q),
      .plan_control_present(present),
      .plan_control_child(plan_child_q),
      .plan_control_node_kept(node_kept),
      .plan_control_count(count_q),
      .plan_control_copy_needed(copy_needed_q),
      .plan_control_fresh_needed(fresh_needed_q),
      .plan_control_fresh_level(fresh_level),
      .plan_control_fresh_node(fresh_node),
      .plan_control_fresh_addr(fresh_addr),
      .plan_control_alloc_list(alloc_list_q),
      .plan_control_alloc_reserve(alloc_reserve_q),
      .plan_control_reclaim_list(reclaim_list_q),
      .plan_control_commit_seq(commit_seq_q),
      .plan_control_copy_cmd(copy_cmd_q),
      .plan_control_commit_mem(commit_mem_q),
      .plan_control_commit_addr(commit_addr_q),
      .plan_control_commit_data(commit_data_q)
  );

  // COMMAND CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTRL_IDLE;
      status_q <= ST_OK;
      route_host_done_valid <= 1'b0;
      control_fabric_req_valid <= 1'b0;
      control_walk_start <= 1'b0;
      control_copy_start <= 1'b0;
      alloc_count_q <= '0;
      alloc_pos_q <= '0;
      free_pos_q <= '0;
      alloc_asked_q <= 1'b0;
      alloc_retried_q <= 1'b0;
      reclaim_count_q <= '0;
      reclaim_pos_q <= '0;
      fresh_pos_q <= '0;
    end else begin
      route_host_done_valid <= 1'b0;
      control_walk_start <= 1'b0;
      control_copy_start <= 1'b0;
      if (req_accepted) control_fabric_req_valid <= 1'b0;
      unique case (state_q)
        CTRL_IDLE: begin
          if (host_route_cmd_valid && route_host_cmd_ready) begin
            status_q <= ST_OK;
            alloc_count_q <= '0;
            alloc_pos_q <= '0;
            free_pos_q <= '0;
            alloc_asked_q <= 1'b0;
            alloc_retried_q <= 1'b0;
            reclaim_count_q <= '0;
            reclaim_pos_q <= '0;
            fresh_pos_q <= '0;
            state_q <= CTRL_CHECK;
          end
        end

        // The dispatch has checked the command, and the prefix fits the trie.
        CTRL_CHECK: begin
          control_walk_start <= 1'b1;
          state_q <= CTRL_WALK;
        end

        CTRL_WALK: begin
          if (walk_control_done) begin
            if (walk_control_error) begin
              status_q <= ST_ECC_ERROR;
              state_q  <= CTRL_FINISH;
            end else begin
              state_q <= CTRL_DECIDE;
            end
          end
        end

        CTRL_DECIDE: begin
          if (length_q == '0) begin
            if (opcode_q == OP_ROUTE_ADD && walk_control_root.default_valid) begin
              status_q <= ST_EXISTS;
              state_q  <= CTRL_FINISH;
            end else if (opcode_q != OP_ROUTE_ADD && !walk_control_root.default_valid) begin
              status_q <= ST_NOT_FOUND;
              state_q  <= CTRL_FINISH;
            end else begin
              state_q <= CTRL_DEFAULT;
            end
          end else if (opcode_q == OP_ROUTE_ADD && present) begin
            status_q <= ST_EXISTS;
            state_q  <= CTRL_FINISH;
          end else if (opcode_q != OP_ROUTE_ADD && !present) begin
            status_q <= ST_NOT_FOUND;
            state_q  <= CTRL_FINISH;
          end else begin
            state_q <= CTRL_LOAD;
          end
        end

        CTRL_DEFAULT: state_q <= CTRL_COMMIT;
        CTRL_LOAD: state_q <= CTRL_COUNT;
        CTRL_COUNT: state_q <= CTRL_PLAN;

        CTRL_PLAN: begin
          if (opcode_q == OP_ROUTE_MOD) begin
            state_q <= CTRL_MOD_READ;
          end else if (opcode_q == OP_ROUTE_ADD && !plan_child_q) begin
            alloc_count_q <= ListIndexW'(1);
            reclaim_count_q <= ListIndexW'(count_q != '0);
            state_q <= CTRL_ALLOC;
          end else if (opcode_q == OP_ROUTE_ADD) begin
            alloc_count_q <= ListIndexW'(target_q - depth_q) + ListIndexW'(1);
            reclaim_count_q <= ListIndexW'(count_q != '0);
            state_q <= CTRL_ALLOC;
          end else begin
            // Removal: one detached block per level, at most one new block
            reclaim_count_q <= reclaim_count_q + ListIndexW'(1);
            if (count_q > RankW'(1)) begin
              alloc_count_q <= ListIndexW'(1);
              state_q <= CTRL_ALLOC;
            end else if (node_kept) begin
              state_q <= CTRL_ALLOC;
            end else begin
              state_q <= CTRL_LOAD;
            end
          end
        end

        CTRL_ALLOC: begin
          if (alloc_pos_q == alloc_count_q) begin
            state_q <= CTRL_PATCH;
          end else begin
            if (control_alloc_req_valid && alloc_control_req_ready) alloc_asked_q <= 1'b1;
            if (alloc_control_rsp_valid) begin
              alloc_asked_q <= 1'b0;
              if (alloc_control_rsp_ok) begin
                alloc_pos_q <= alloc_pos_q + ListIndexW'(1);
              end else begin
                status_q <= ST_OUT_OF_MEMORY;
                state_q  <= CTRL_FREE;
              end
            end
          end
        end

        CTRL_FREE: begin
          if (free_pos_q == alloc_pos_q) begin
            if (status_q == ST_OUT_OF_MEMORY && !alloc_retried_q && reclaim_control_not_empty) begin
              state_q <= CTRL_REFILL;
            end else begin
              state_q <= CTRL_FINISH;
            end
          end else if (alloc_control_free_ready) begin
            free_pos_q <= free_pos_q + ListIndexW'(1);
          end
        end

        // Blocks waiting for their grace period may be all that is missing,
        // so one retry follows once the reclaim queue is empty.
        CTRL_REFILL: begin
          if (!reclaim_control_not_empty) begin
            status_q <= ST_OK;
            alloc_retried_q <= 1'b1;
            alloc_pos_q <= '0;
            free_pos_q <= '0;
            state_q <= CTRL_ALLOC;
          end
        end

        CTRL_PATCH: begin
          if (fresh_needed_q) state_q <= CTRL_FRESH;
          else if (copy_needed_q) state_q <= CTRL_COPY;
          else state_q <= CTRL_COMMIT;
        end

        CTRL_FRESH: begin
          if (req_free) begin
            if (fresh_pos_q != '0 && fresh_level < depth_q + LevelW'(2)) begin
              state_q <= CTRL_COPY;
            end else begin
              control_fabric_req_valid <= 1'b1;
              fresh_pos_q <= fresh_pos_q + ListIndexW'(1);
            end
          end
        end

        CTRL_COPY: begin
          if (!control_fabric_req_valid) begin
            control_copy_start <= 1'b1;
            state_q <= CTRL_COPY_WAIT;
          end
        end

        CTRL_COPY_WAIT: begin
          if (copy_control_done) begin
            if (copy_control_error) begin
              status_q <= ST_ECC_ERROR;
              state_q  <= CTRL_FREE;
            end else begin
              state_q <= CTRL_COMMIT;
            end
          end
        end

        CTRL_MOD_READ: begin
          control_fabric_req_valid <= 1'b1;
          state_q <= CTRL_MOD_WAIT;
        end

        CTRL_MOD_WAIT: begin
          if (rsp_hit) begin
            if (fabric_req_rsp.err_uncorr) begin
              status_q <= ST_ECC_ERROR;
              state_q  <= CTRL_FINISH;
            end else begin
              state_q <= CTRL_COMMIT;
            end
          end
        end

        CTRL_COMMIT: begin
          if (!control_fabric_req_valid) begin
            control_fabric_req_valid <= 1'b1;
            state_q <= CTRL_COMMIT_WAIT;
          end
        end

        CTRL_COMMIT_WAIT: begin
          if (req_accepted) state_q <= CTRL_SEQ_WAIT;
        end

        // Done waits for the commit's perf report, so the sequencer has the
        // commit point and bubble before it builds the completion.
        CTRL_SEQ_WAIT: begin
          if (fabric_req_perf.valid && fabric_req_perf.requester == REQ_ROUTE &&
              fabric_req_perf.commit) begin
            route_host_done_valid <= 1'b1;
            state_q <= (reclaim_count_q != '0) ? CTRL_RECLAIM : CTRL_IDLE;
          end
        end

        CTRL_RECLAIM: begin
          if (reclaim_pos_q == reclaim_count_q) begin
            state_q <= CTRL_IDLE;
          end else if (reclaim_control_push_ready) begin
            reclaim_pos_q <= reclaim_pos_q + ListIndexW'(1);
          end
        end

        CTRL_FINISH: begin
          route_host_done_valid <= 1'b1;
          state_q <= CTRL_IDLE;
        end

        default: state_q <= CTRL_IDLE;
      endcase
    end
  end

  // OWN REQUESTS
  always_ff @(posedge clk) begin
    if (state_q == CTRL_MOD_READ) begin
      control_fabric_req <= '0;
      control_fabric_req.requester <= REQ_ROUTE;
      control_fabric_req.mem <= MEM_ROUTE_RESULT;
      control_fabric_req.addr <= MaintAddrW'(commit_addr_q);
    end else if (state_q == CTRL_FRESH && req_free) begin
      control_fabric_req <= '0;
      control_fabric_req.requester <= REQ_ROUTE;
      control_fabric_req.write <= 1'b1;
      if (fresh_pos_q == '0) begin
        control_fabric_req.mem   <= MEM_ROUTE_RESULT;
        control_fabric_req.addr  <= MaintAddrW'(alloc_list_q[0].addr);
        control_fabric_req.wdata <= MaintDataW'(result_q);
      end else begin
        control_fabric_req.mem   <= level_mem(fresh_level);
        control_fabric_req.addr  <= MaintAddrW'(fresh_addr);
        control_fabric_req.wdata <= MaintDataW'(fresh_node);
      end
    end else if (state_q == CTRL_COMMIT && !control_fabric_req_valid) begin
      control_fabric_req <= '0;
      control_fabric_req.requester <= REQ_ROUTE;
      control_fabric_req.write <= 1'b1;
      control_fabric_req.commit <= 1'b1;
      control_fabric_req.mem <= commit_mem_q;
      control_fabric_req.addr <= MaintAddrW'(commit_addr_q);
      control_fabric_req.wdata <= MaintDataW'(commit_data_q);
    end
  end

  // ALLOCATOR AND RECLAIM PORTS
  always_comb begin
    control_alloc_req_valid = (state_q == CTRL_ALLOC) && (alloc_pos_q != alloc_count_q) &&
        !alloc_asked_q;
    control_alloc_req_bank = alloc_list_q[alloc_pos_q].bank;
    control_alloc_req_order = alloc_list_q[alloc_pos_q].order;
    control_alloc_req_reserve = alloc_reserve_q;
    control_alloc_free_valid = (state_q == CTRL_FREE) && (free_pos_q != alloc_pos_q);
    control_alloc_free = alloc_list_q[free_pos_q];
    control_reclaim_push_valid = (state_q == CTRL_RECLAIM) && (reclaim_pos_q != reclaim_count_q);
    control_reclaim_push = reclaim_list_q[reclaim_pos_q];
    control_reclaim_push_seq = commit_seq_q;
  end

  assign route_host_cmd_ready = (state_q == CTRL_IDLE) && fabric_init_done;
  assign route_host_done_status = status_q;
  assign control_busy = state_q != CTRL_IDLE;
  assign control_walk_family = family_q;
  assign control_walk_vrf = vrf_q;
  assign control_walk_addr = addr_q;
  assign control_walk_target = (length_q == '0) ? LevelW'(1) : target_q;
  assign control_copy_cmd = copy_cmd_q;

endmodule
