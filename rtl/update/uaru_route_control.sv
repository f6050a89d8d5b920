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

  typedef enum logic [4:0] {
    CTRL_IDLE,
    CTRL_CHECK,
    CTRL_WALK,
    CTRL_DECIDE,
    CTRL_DEFAULT,
    CTRL_LOAD,
    CTRL_COUNT,
    CTRL_PLAN,
    CTRL_ALLOC,
    CTRL_FREE,
    CTRL_REFILL,
    CTRL_PATCH,
    CTRL_FRESH,
    CTRL_COPY,
    CTRL_COPY_WAIT,
    CTRL_MOD_READ,
    CTRL_MOD_WAIT,
    CTRL_COMMIT,
    CTRL_COMMIT_WAIT,
    CTRL_SEQ_WAIT,
    CTRL_RECLAIM,
    CTRL_FINISH
  } ctrl_state_e;

  ctrl_state_e state_q;
  cmd_status_e status_q;
  opcode_e opcode_q;
  family_e family_q;
  logic [VrfW-1:0] vrf_q;
  logic [PrefixLenW-1:0] length_q;
  route_res_t result_q;
  logic [AddrW-1:0] addr_q;
  logic [LevelW-1:0] target_q;
  logic [RankW-1:0] int_index_q;
  logic [LevelW-1:0] depth_q;
  logic [LevelW-1:0] plan_level_q;
  logic plan_child_q;  // work on the child block, else on results
  trie_node_t plan_node_q;
  logic [RankW-1:0] count_q;
  logic [RankW-1:0] rank_q;

  block_t alloc_list_q[MaxBlockList];
  logic [ListIndexW-1:0] alloc_count_q;
  logic [ListIndexW-1:0] alloc_pos_q;
  logic [ListIndexW-1:0] free_pos_q;
  logic alloc_asked_q;
  logic alloc_reserve_q;
  logic alloc_retried_q;
  block_t reclaim_list_q[MaxBlockList];
  logic [ListIndexW-1:0] reclaim_count_q;
  logic [ListIndexW-1:0] reclaim_pos_q;
  logic [BubbleSeqW-1:0] commit_seq_q;

  copy_cmd_t copy_cmd_q;
  logic copy_needed_q;
  logic fresh_needed_q;
  logic [ListIndexW-1:0] fresh_pos_q;
  mem_id_e commit_mem_q;
  logic [BlockAddrW-1:0] commit_addr_q;
  trie_root_t commit_data_q;
  logic patch_result_q;  // commit takes the new result block
  logic patch_child_q;  // commit takes the new child block

  /* verilator lint_off UNUSEDSIGNAL */
  cmd_route_t route_cmd;  // reserved fields unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] chunk[NumTrieLevel];
  logic [LevelW-1:0] target_next;
  logic [RankW-1:0] int_index_next;
  logic [5:0] plan_chunk;
  logic [IntBitmapW-1:0] int_bit;
  logic [ExtBitmapW-1:0] ext_bit;
  logic [127:0] count_bits;
  logic [127:0] rank_bits;
  logic [ExtBitmapW-1:0] ext_below;
  logic [IntBitmapW-1:0] int_below;
  logic present;
  logic rsp_hit;
  logic req_free;
  logic req_accepted;
  logic [LevelW-1:0] fresh_level;
  trie_node_t fresh_node;
  logic [BlockAddrW-1:0] fresh_addr;
  logic [BlockAddrW-1:0] copy_dst_addr;
  trie_node_t item_node;
  logic [LevelW-1:0] parent_level;
  logic node_kept;

  assign route_cmd = cmd_route_t'(host_route_cmd.payload);
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE);
  assign req_free = !control_fabric_req_valid || fabric_control_req_ready;
  assign req_accepted = control_fabric_req_valid && fabric_control_req_ready;

  // PREFIX GEOMETRY
  for (genvar k = 0; k < NumTrieLevel; k++) begin : g_chunk
    assign chunk[k] = addr_q[AddrW-1-Stride*k-:Stride];
  end

  always_comb begin
    logic [PrefixLenW-1:0] relative;
    logic [           5:0] top_bits;
    target_next = LevelW'(1);
    for (int k = 1; k < NumTrieLevel; k++) begin
      if (length_q > PrefixLenW'(Stride * k)) target_next = LevelW'(k + 1);
    end
    relative = length_q - PrefixLenW'(Stride) * PrefixLenW'(target_next - LevelW'(1));
    top_bits = chunk[target_next-LevelW'(1)] >> (PrefixLenW'(Stride) - relative);
    int_index_next = RankW'((8'd1 << relative) - 8'd2) + RankW'(top_bits);
  end

  assign plan_chunk = chunk[plan_level_q-LevelW'(1)];
  assign int_bit = IntBitmapW'(1) << int_index_q;
  assign ext_bit = ExtBitmapW'(1) << plan_chunk;
  assign present = (depth_q == target_q) &&
      walk_control_node[target_q-LevelW'(1)].int_bitmap[int_index_q];
  assign count_bits = plan_child_q ? 128'(plan_node_q.ext_bitmap) : 128'(plan_node_q.int_bitmap);
  assign ext_below = plan_node_q.ext_bitmap & (ext_bit - ExtBitmapW'(1));
  assign int_below = plan_node_q.int_bitmap & (int_bit - IntBitmapW'(1));
  assign rank_bits = plan_child_q ? 128'(ext_below) : 128'(int_below);
  assign parent_level = plan_level_q - LevelW'(1);

  // A node stays when it keeps a prefix or a child after the removal, and the
  // root always stays.
  assign node_kept = (plan_level_q == LevelW'(1)) ||
      (plan_child_q ? plan_node_q.int_bitmap != '0 : plan_node_q.ext_bitmap != '0);

  // FRESH WORDS
  // Entry 0 of the list is the result word, entry 1 the parent's new child
  // block, and entry 2 + (target - j) the one-word block of new node j.
  always_comb begin
    fresh_level = target_q - LevelW'(fresh_pos_q) + LevelW'(1);
    fresh_node  = '0;
    fresh_addr  = alloc_list_q[fresh_pos_q+ListIndexW'(1)].addr;
    if (fresh_level == target_q) begin
      fresh_node.int_bitmap  = int_bit;
      fresh_node.result_base = alloc_list_q[0].addr;
    end else begin
      fresh_node.ext_bitmap = ExtBitmapW'(1) << chunk[fresh_level-LevelW'(1)];
      fresh_node.child_base = ChildBaseW'(alloc_list_q[fresh_pos_q].addr);
    end
    item_node = '0;
    if (target_q == depth_q + LevelW'(1)) begin
      item_node.int_bitmap  = int_bit;
      item_node.result_base = alloc_list_q[0].addr;
    end else begin
      item_node.ext_bitmap = ExtBitmapW'(1) << chunk[depth_q];
      item_node.child_base = ChildBaseW'(alloc_list_q[ListIndexW'(target_q-depth_q)].addr);
    end
    copy_dst_addr = plan_child_q && opcode_q == OP_ROUTE_ADD ? alloc_list_q[1].addr :
        alloc_list_q[0].addr;
  end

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

  // COMMAND FIELDS
  always_ff @(posedge clk) begin
    if (state_q == CTRL_IDLE && host_route_cmd_valid && route_host_cmd_ready) begin
      opcode_q <= host_route_cmd.opcode;
      family_q <= route_cmd.family;
      vrf_q <= route_cmd.vrf;
      length_q <= route_cmd.length;
      result_q <= route_cmd.result;
      if (route_cmd.family == FAMILY_IPV4) begin
        addr_q <= {route_cmd.prefix[Ipv4W-1:0], (AddrW - Ipv4W)'(0)} &
            ~({AddrW{1'b1}} >> route_cmd.length);
      end else begin
        addr_q <= route_cmd.prefix & ~({AddrW{1'b1}} >> route_cmd.length);
      end
    end
    if (state_q == CTRL_CHECK) begin
      target_q <= target_next;
      int_index_q <= int_index_next;
    end
    if (state_q == CTRL_WALK && walk_control_done) depth_q <= walk_control_depth;
  end

  // PLAN
  always_ff @(posedge clk) begin
    if (state_q == CTRL_DECIDE) begin
      copy_needed_q <= 1'b0;
      fresh_needed_q <= 1'b0;
      patch_result_q <= 1'b0;
      patch_child_q <= 1'b0;
      alloc_reserve_q <= opcode_q == OP_ROUTE_DEL;
      plan_child_q <= opcode_q == OP_ROUTE_ADD && depth_q != target_q;
      plan_level_q <= (opcode_q == OP_ROUTE_ADD) ? depth_q : target_q;
    end
    if (state_q == CTRL_LOAD) plan_node_q <= walk_control_node[plan_level_q-LevelW'(1)];
    if (state_q == CTRL_COUNT) begin
      count_q <= popcount_128(count_bits);
      rank_q  <= popcount_128(rank_bits);
    end

    if (state_q == CTRL_DEFAULT) begin
      commit_mem_q <= MEM_TRIE_L1;
      commit_addr_q <= BlockAddrW'(trie_root_addr(family_q, vrf_q));
      commit_data_q <= walk_control_root;
      commit_data_q.default_valid <= opcode_q != OP_ROUTE_DEL;
      commit_data_q.default_result <= (opcode_q != OP_ROUTE_DEL) ? result_q : '0;
    end

    if (state_q == CTRL_PLAN) begin
      commit_mem_q  <= level_mem(plan_level_q);
      commit_addr_q <= BlockAddrW'(walk_control_word[plan_level_q-LevelW'(1)]);
      commit_data_q <= '0;
      if (plan_level_q == LevelW'(1)) begin
        commit_data_q.default_valid  <= walk_control_root.default_valid;
        commit_data_q.default_result <= walk_control_root.default_result;
      end
      copy_cmd_q <= '0;
      if (opcode_q == OP_ROUTE_MOD) begin
        commit_mem_q  <= MEM_ROUTE_RESULT;
        commit_addr_q <= plan_node_q.result_base + BlockAddrW'(rank_q >> 2);
      end else if (opcode_q == OP_ROUTE_ADD && !plan_child_q) begin
        // Add into an existing node
        alloc_list_q[0] <= '{
            bank: BankResult,
            addr: '0,
            order: block_order(result_words(count_q + RankW'(1)))
        };
        reclaim_list_q[0] <= '{
            bank: BankResult,
            addr: plan_node_q.result_base,
            order: block_order(result_words(count_q))
        };
        copy_cmd_q <= '{
            insert: 1'b1,
            result: 1'b1,
            mem: MEM_ROUTE_RESULT,
            src_base: plan_node_q.result_base,
            src_words: result_words(count_q),
            dst_base: '0,
            dst_words: result_words(count_q + RankW'(1)),
            rank: rank_q,
            count: count_q + RankW'(1),
            item: TrieNodeW'(result_q)
        };
        copy_needed_q <= 1'b1;
        patch_result_q <= 1'b1;
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.int_bitmap <= plan_node_q.int_bitmap | int_bit;
      end else if (opcode_q == OP_ROUTE_ADD) begin
        // Path ends early: new nodes below the deepest one
        alloc_list_q[0] <= '{bank: BankResult, addr: '0, order: '0};
        alloc_list_q[1] <= '{
            bank: level_bank(plan_level_q + LevelW'(1)),
            addr: '0,
            order: block_order(WordCountW'(count_q) + WordCountW'(1))
        };
        for (int i = 2; i < MaxBlockList; i++) begin
          alloc_list_q[i] <= '{bank: level_bank(target_q - LevelW'(i - 2)), addr: '0, order: '0};
        end
        reclaim_list_q[0] <= '{
            bank: level_bank(plan_level_q + LevelW'(1)),
            addr: BlockAddrW'(plan_node_q.child_base),
            order: block_order(WordCountW'(count_q))
        };
        copy_cmd_q <= '{
            insert: 1'b1,
            result: 1'b0,
            mem: level_mem(plan_level_q + LevelW'(1)),
            src_base: BlockAddrW'(plan_node_q.child_base),
            src_words: WordCountW'(count_q),
            dst_base: '0,
            dst_words: WordCountW'(count_q) + WordCountW'(1),
            rank: rank_q,
            count: '0,
            item: '0
        };
        copy_needed_q <= 1'b1;
        fresh_needed_q <= 1'b1;
        patch_child_q <= 1'b1;
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.ext_bitmap <= plan_node_q.ext_bitmap | ext_bit;
      end else if (!plan_child_q) begin
        // Delete at the target node
        alloc_list_q[0] <= '{
            bank: BankResult,
            addr: '0,
            order: block_order(result_words(count_q - RankW'(1)))
        };
        reclaim_list_q[reclaim_count_q] <= '{
            bank: BankResult,
            addr: plan_node_q.result_base,
            order: block_order(result_words(count_q))
        };
        copy_cmd_q <= '{
            insert: 1'b0,
            result: 1'b1,
            mem: MEM_ROUTE_RESULT,
            src_base: plan_node_q.result_base,
            src_words: result_words(count_q),
            dst_base: '0,
            dst_words: result_words(count_q - RankW'(1)),
            rank: rank_q,
            count: count_q - RankW'(1),
            item: '0
        };
        copy_needed_q <= count_q > RankW'(1);
        patch_result_q <= count_q > RankW'(1);
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.int_bitmap <= plan_node_q.int_bitmap & ~int_bit;
        if (count_q == RankW'(1)) commit_data_q.node.result_base <= '0;
        plan_child_q <= 1'b1;
        plan_level_q <= parent_level;
      end else begin
        // Delete of an emptied child from its parent's block
        alloc_list_q[0] <= '{
            bank: level_bank(plan_level_q + LevelW'(1)),
            addr: '0,
            order: block_order(WordCountW'(count_q) - WordCountW'(1))
        };
        reclaim_list_q[reclaim_count_q] <= '{
            bank: level_bank(plan_level_q + LevelW'(1)),
            addr: BlockAddrW'(plan_node_q.child_base),
            order: block_order(WordCountW'(count_q))
        };
        copy_cmd_q <= '{
            insert: 1'b0,
            result: 1'b0,
            mem: level_mem(plan_level_q + LevelW'(1)),
            src_base: BlockAddrW'(plan_node_q.child_base),
            src_words: WordCountW'(count_q),
            dst_base: '0,
            dst_words: WordCountW'(count_q) - WordCountW'(1),
            rank: rank_q,
            count: '0,
            item: '0
        };
        copy_needed_q <= count_q > RankW'(1);
        patch_child_q <= count_q > RankW'(1);
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.ext_bitmap <= plan_node_q.ext_bitmap & ~ext_bit;
        if (count_q == RankW'(1)) commit_data_q.node.child_base <= '0;
        plan_level_q <= parent_level;
      end
    end

    if (state_q == CTRL_ALLOC && alloc_control_rsp_valid && alloc_control_rsp_ok) begin
      alloc_list_q[alloc_pos_q].addr <= alloc_control_rsp_addr;
    end

    if (state_q == CTRL_PATCH) begin
      copy_cmd_q.dst_base <= copy_dst_addr;
      if (fresh_needed_q) copy_cmd_q.item <= item_node;
      if (patch_result_q) commit_data_q.node.result_base <= copy_dst_addr;
      if (patch_child_q) commit_data_q.node.child_base <= ChildBaseW'(copy_dst_addr);
    end

    if (state_q == CTRL_MOD_WAIT && rsp_hit) begin
      commit_data_q <= trie_root_t'(fabric_req_rsp.rdata[TrieRootW-1:0]);
      commit_data_q[rank_q[1:0]*RouteResW+:RouteResW] <= result_q;
    end

    if (state_q == CTRL_SEQ_WAIT) commit_seq_q <= fabric_req_perf.seq;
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
