// Plan of one trie route command: prefix geometry, blocks to take and free, copy and commit words.
module uaru_route_plan
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ctrl_state_e control_plan_state,
    input logic control_plan_accept,
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t host_route_cmd,  // payload only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ListIndexW-1:0] control_plan_alloc_pos,
    input logic [ListIndexW-1:0] control_plan_reclaim_count,
    input logic [ListIndexW-1:0] control_plan_fresh_pos,
    input logic control_plan_rsp_hit,
    input logic walk_control_done,
    input logic [LevelW-1:0] walk_control_depth,
    input trie_root_t walk_control_root,
    input trie_node_t walk_control_node[NumTrieLevel],
    input logic [ChildBaseW-1:0] walk_control_word[NumTrieLevel],
    input logic alloc_control_rsp_valid,
    input logic alloc_control_rsp_ok,
    input logic [BlockAddrW-1:0] alloc_control_rsp_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_perf_t fabric_req_perf,  // the commit bubble seq only
    input maint_rsp_t fabric_req_rsp,  // data only
    /* verilator lint_on UNUSEDSIGNAL */
    output opcode_e plan_control_opcode,
    output family_e plan_control_family,
    output logic [VrfW-1:0] plan_control_vrf,
    output logic [PrefixLenW-1:0] plan_control_length,
    output route_res_t plan_control_result,
    output logic [AddrW-1:0] plan_control_addr,
    output logic [LevelW-1:0] plan_control_target,
    output logic [LevelW-1:0] plan_control_depth,
    output logic plan_control_present,
    output logic plan_control_child,
    output logic plan_control_node_kept,
    output logic [RankW-1:0] plan_control_count,
    output logic plan_control_copy_needed,
    output logic plan_control_fresh_needed,
    output logic [LevelW-1:0] plan_control_fresh_level,
    output trie_node_t plan_control_fresh_node,
    output logic [BlockAddrW-1:0] plan_control_fresh_addr,
    output block_t plan_control_alloc_list[MaxBlockList],
    output logic plan_control_alloc_reserve,
    output block_t plan_control_reclaim_list[MaxBlockList],
    output logic [BubbleSeqW-1:0] plan_control_commit_seq,
    output copy_cmd_t plan_control_copy_cmd,
    output mem_id_e plan_control_commit_mem,
    output logic [BlockAddrW-1:0] plan_control_commit_addr,
    output trie_root_t plan_control_commit_data
);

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
  logic alloc_reserve_q;
  block_t reclaim_list_q[MaxBlockList];
  logic [BubbleSeqW-1:0] commit_seq_q;
  copy_cmd_t copy_cmd_q;
  logic copy_needed_q;
  logic fresh_needed_q;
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
  logic [LevelW-1:0] fresh_level;
  trie_node_t fresh_node;
  logic [BlockAddrW-1:0] fresh_addr;
  logic [BlockAddrW-1:0] copy_dst_addr;
  trie_node_t item_node;
  logic [LevelW-1:0] parent_level;
  logic node_kept;

  assign route_cmd = cmd_route_t'(host_route_cmd.payload);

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
    fresh_level = target_q - LevelW'(control_plan_fresh_pos) + LevelW'(1);
    fresh_node  = '0;
    fresh_addr  = alloc_list_q[control_plan_fresh_pos+ListIndexW'(1)].addr;
    if (fresh_level == target_q) begin
      fresh_node.int_bitmap  = int_bit;
      fresh_node.result_base = alloc_list_q[0].addr;
    end else begin
      fresh_node.ext_bitmap = ExtBitmapW'(1) << chunk[fresh_level-LevelW'(1)];
      fresh_node.child_base = ChildBaseW'(alloc_list_q[control_plan_fresh_pos].addr);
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
      opcode_q <= OP_ROUTE_ADD;
      length_q <= '0;
      target_q <= LevelW'(1);
      int_index_q <= '0;
      depth_q <= LevelW'(1);
    end else begin
      if (control_plan_accept) begin
        opcode_q <= host_route_cmd.opcode;
        length_q <= route_cmd.length;
      end
      if (control_plan_state == CTRL_CHECK) begin
        target_q <= target_next;
        int_index_q <= int_index_next;
      end
      if (control_plan_state == CTRL_WALK && walk_control_done) depth_q <= walk_control_depth;
    end
  end

  // COMMAND FIELDS
  always_ff @(posedge clk) begin
    if (control_plan_accept) begin
      family_q <= route_cmd.family;
      vrf_q <= route_cmd.vrf;
      result_q <= route_cmd.result;
      if (route_cmd.family == FAMILY_IPV4) begin
        addr_q <= {route_cmd.prefix[Ipv4W-1:0], (AddrW - Ipv4W)'(0)} &
            ~({AddrW{1'b1}} >> route_cmd.length);
      end else begin
        addr_q <= route_cmd.prefix & ~({AddrW{1'b1}} >> route_cmd.length);
      end
    end
  end

  // PLAN CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_needed_q <= 1'b0;
      fresh_needed_q <= 1'b0;
      patch_result_q <= 1'b0;
      patch_child_q <= 1'b0;
      alloc_reserve_q <= 1'b0;
      plan_child_q <= 1'b0;
      plan_level_q <= LevelW'(1);
      count_q <= '0;
    end else begin
      if (control_plan_state == CTRL_DECIDE) begin
        copy_needed_q <= 1'b0;
        fresh_needed_q <= 1'b0;
        patch_result_q <= 1'b0;
        patch_child_q <= 1'b0;
        alloc_reserve_q <= opcode_q == OP_ROUTE_DEL;
        plan_child_q <= opcode_q == OP_ROUTE_ADD && depth_q != target_q;
        plan_level_q <= (opcode_q == OP_ROUTE_ADD) ? depth_q : target_q;
      end
      if (control_plan_state == CTRL_COUNT) count_q <= popcount_128(count_bits);

      if (control_plan_state == CTRL_PLAN && opcode_q != OP_ROUTE_MOD) begin
        if (opcode_q == OP_ROUTE_ADD && !plan_child_q) begin
          copy_needed_q  <= 1'b1;
          patch_result_q <= 1'b1;
        end else if (opcode_q == OP_ROUTE_ADD) begin
          copy_needed_q  <= 1'b1;
          fresh_needed_q <= 1'b1;
          patch_child_q  <= 1'b1;
        end else if (!plan_child_q) begin
          copy_needed_q  <= count_q > RankW'(1);
          patch_result_q <= count_q > RankW'(1);
          plan_child_q   <= 1'b1;
          plan_level_q   <= parent_level;
        end else begin
          copy_needed_q <= count_q > RankW'(1);
          patch_child_q <= count_q > RankW'(1);
          plan_level_q  <= parent_level;
        end
      end
    end
  end

  // PLAN WORDS
  always_ff @(posedge clk) begin
    if (control_plan_state == CTRL_LOAD) plan_node_q <= walk_control_node[plan_level_q-LevelW'(1)];
    if (control_plan_state == CTRL_COUNT) rank_q <= popcount_128(rank_bits);

    if (control_plan_state == CTRL_DEFAULT) begin
      commit_mem_q <= MEM_TRIE_L1;
      commit_addr_q <= BlockAddrW'(trie_root_addr(family_q, vrf_q));
      commit_data_q <= walk_control_root;
      commit_data_q.default_valid <= opcode_q != OP_ROUTE_DEL;
      commit_data_q.default_result <= (opcode_q != OP_ROUTE_DEL) ? result_q : '0;
    end

    if (control_plan_state == CTRL_PLAN) begin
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
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.ext_bitmap <= plan_node_q.ext_bitmap | ext_bit;
      end else if (!plan_child_q) begin
        // Delete at the target node
        alloc_list_q[0] <= '{
            bank: BankResult,
            addr: '0,
            order: block_order(result_words(count_q - RankW'(1)))
        };
        reclaim_list_q[control_plan_reclaim_count] <= '{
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
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.int_bitmap <= plan_node_q.int_bitmap & ~int_bit;
        if (count_q == RankW'(1)) commit_data_q.node.result_base <= '0;
      end else begin
        // Delete of an emptied child from its parent's block
        alloc_list_q[0] <= '{
            bank: level_bank(plan_level_q + LevelW'(1)),
            addr: '0,
            order: block_order(WordCountW'(count_q) - WordCountW'(1))
        };
        reclaim_list_q[control_plan_reclaim_count] <= '{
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
        commit_data_q.node <= plan_node_q;
        commit_data_q.node.ext_bitmap <= plan_node_q.ext_bitmap & ~ext_bit;
        if (count_q == RankW'(1)) commit_data_q.node.child_base <= '0;
      end
    end

    if (control_plan_state == CTRL_ALLOC && alloc_control_rsp_valid && alloc_control_rsp_ok) begin
      alloc_list_q[control_plan_alloc_pos].addr <= alloc_control_rsp_addr;
    end

    if (control_plan_state == CTRL_PATCH) begin
      copy_cmd_q.dst_base <= copy_dst_addr;
      if (fresh_needed_q) copy_cmd_q.item <= item_node;
      if (patch_result_q) commit_data_q.node.result_base <= copy_dst_addr;
      if (patch_child_q) commit_data_q.node.child_base <= ChildBaseW'(copy_dst_addr);
    end

    if (control_plan_state == CTRL_MOD_WAIT && control_plan_rsp_hit) begin
      commit_data_q <= trie_root_t'(fabric_req_rsp.rdata[TrieRootW-1:0]);
      commit_data_q[rank_q[1:0]*RouteResW+:RouteResW] <= result_q;
    end

    if (control_plan_state == CTRL_SEQ_WAIT) commit_seq_q <= fabric_req_perf.seq;
  end

  // OUTPUTS
  assign plan_control_opcode = opcode_q;
  assign plan_control_family = family_q;
  assign plan_control_vrf = vrf_q;
  assign plan_control_length = length_q;
  assign plan_control_result = result_q;
  assign plan_control_addr = addr_q;
  assign plan_control_target = target_q;
  assign plan_control_depth = depth_q;
  assign plan_control_present = present;
  assign plan_control_child = plan_child_q;
  assign plan_control_node_kept = node_kept;
  assign plan_control_count = count_q;
  assign plan_control_copy_needed = copy_needed_q;
  assign plan_control_fresh_needed = fresh_needed_q;
  assign plan_control_fresh_level = fresh_level;
  assign plan_control_fresh_node = fresh_node;
  assign plan_control_fresh_addr = fresh_addr;
  for (genvar i = 0; i < MaxBlockList; i++) begin : g_alloc_list
    assign plan_control_alloc_list[i] = alloc_list_q[i];
  end
  assign plan_control_alloc_reserve = alloc_reserve_q;
  for (genvar i = 0; i < MaxBlockList; i++) begin : g_reclaim_list
    assign plan_control_reclaim_list[i] = reclaim_list_q[i];
  end
  assign plan_control_commit_seq = commit_seq_q;
  assign plan_control_copy_cmd = copy_cmd_q;
  assign plan_control_commit_mem = commit_mem_q;
  assign plan_control_commit_addr = commit_addr_q;
  assign plan_control_commit_data = commit_data_q;

endmodule
