// Reads the root word and the trie nodes along one prefix, one level at a time.
module uaru_route_walk
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic control_walk_start,
    input family_e control_walk_family,
    input logic [VrfW-1:0] control_walk_vrf,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AddrW-1:0] control_walk_addr,  // masked, levels use the top 66 bits
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LevelW-1:0] control_walk_target,  // level that holds the prefix
    output logic walk_control_done,
    output logic walk_control_error,
    output logic [LevelW-1:0] walk_control_depth,  // deepest level read
    output trie_root_t walk_control_root,
    output trie_node_t walk_control_node[NumTrieLevel],
    output logic [ChildBaseW-1:0] walk_control_word[NumTrieLevel],  // word address per level
    output logic walk_fabric_req_valid,
    output maint_req_t walk_fabric_req,
    input logic fabric_walk_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_rsp_t fabric_req_rsp  // data, valid, requester and error only
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_POST,
    WALK_WAIT,
    WALK_STEP,
    WALK_NEXT
  } walk_state_e;

  walk_state_e                  state_q;
  logic        [    LevelW-1:0] level_q;
  logic        [ChildBaseW-1:0] word_q;
  logic        [     RankW-1:0] child_rank_q;
  logic                         rsp_hit;
  logic                         done_q;
  logic                         error_q;
  logic        [           5:0] chunk                            [NumTrieLevel];
  logic        [           5:0] level_chunk;
  /* verilator lint_off UNUSEDSIGNAL */
  trie_node_t                   level_node;  // child fields only
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ExtBitmapW-1:0] below_mask;

  // LEVEL CHUNKS
  for (genvar k = 0; k < NumTrieLevel; k++) begin : g_chunk
    assign chunk[k] = control_walk_addr[AddrW-1-Stride*k-:Stride];
  end

  assign level_chunk = chunk[level_q-LevelW'(1)];
  assign level_node = walk_control_node[level_q-LevelW'(1)];
  assign below_mask = (ExtBitmapW'(1) << level_chunk) - ExtBitmapW'(1);
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE);

  // WALK CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      level_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      walk_fabric_req_valid <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      if (walk_fabric_req_valid && fabric_walk_req_ready) walk_fabric_req_valid <= 1'b0;
      unique case (state_q)
        WALK_IDLE: begin
          if (control_walk_start) begin
            level_q <= LevelW'(1);
            state_q <= WALK_POST;
          end
        end
        WALK_POST: begin
          walk_fabric_req_valid <= 1'b1;
          state_q <= WALK_WAIT;
        end
        WALK_WAIT: begin
          if (rsp_hit) begin
            if (fabric_req_rsp.err_uncorr) begin
              done_q  <= 1'b1;
              error_q <= 1'b1;
              state_q <= WALK_IDLE;
            end else if (level_q == control_walk_target) begin
              done_q  <= 1'b1;
              state_q <= WALK_IDLE;
            end else begin
              state_q <= WALK_STEP;
            end
          end
        end
        WALK_STEP: begin
          if (level_node.ext_bitmap[level_chunk]) begin
            state_q <= WALK_NEXT;
          end else begin
            done_q  <= 1'b1;
            state_q <= WALK_IDLE;
          end
        end
        WALK_NEXT: begin
          level_q <= level_q + LevelW'(1);
          state_q <= WALK_POST;
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // NODE RECORD
  always_ff @(posedge clk) begin
    if (state_q == WALK_IDLE && control_walk_start) begin
      word_q <= ChildBaseW'(trie_root_addr(control_walk_family, control_walk_vrf));
    end
    if (state_q == WALK_STEP) begin
      child_rank_q <= popcount_128(128'(level_node.ext_bitmap & below_mask));
    end
    if (state_q == WALK_NEXT) begin
      word_q <= level_node.child_base + ChildBaseW'(child_rank_q);
    end
    if (state_q == WALK_WAIT && rsp_hit && level_q == LevelW'(1)) begin
      walk_control_root <= trie_root_t'(fabric_req_rsp.rdata[TrieRootW-1:0]);
    end
  end

  for (genvar k = 0; k < NumTrieLevel; k++) begin : g_record
    always_ff @(posedge clk) begin
      if (state_q == WALK_WAIT && rsp_hit && level_q == LevelW'(k + 1)) begin
        walk_control_node[k] <= trie_node_t'(fabric_req_rsp.rdata[TrieNodeW-1:0]);
        walk_control_word[k] <= word_q;
      end
    end
  end

  // READ REQUEST
  always_comb begin
    walk_fabric_req = '0;
    walk_fabric_req.requester = REQ_ROUTE;
    walk_fabric_req.mem = level_mem(level_q);
    walk_fabric_req.addr = MaintAddrW'(word_q);
  end

  assign walk_control_done  = done_q;
  assign walk_control_error = error_q;
  assign walk_control_depth = level_q;

endmodule
