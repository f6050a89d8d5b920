// Host table insert, delete and modify, with a bounded breadth-first cuckoo search.
module uaru_route_host
  import uaru_pkg::*;
  import uaru_route_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dispatch_host_start,
    input route_cmd_t dispatch_host_cmd,
    output logic host_dispatch_done,
    output cmd_status_e host_dispatch_status,
    output logic host_dispatch_busy,
    output logic host_fabric_req_valid,
    output maint_req_t host_fabric_req,
    input logic fabric_host_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_perf_t fabric_req_perf,  // valid and requester only
    input maint_rsp_t fabric_req_rsp,  // data, valid, requester and error
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MoveLimitW-1:0] csr_host_move_limit,
    input logic [BucketBudgetW-1:0] csr_host_bucket_budget,
    output logic [31:0] host_csr_routes,
    output logic [31:0] host_csr_moves
);

  localparam int unsigned OutstandingW = 4;
  localparam int unsigned ReadCountW = BucketBudgetW + 1;

  typedef enum logic [4:0] {
    HOST_IDLE,
    HOST_KEY_HASH,
    HOST_ROOT0,
    HOST_ROOT1,
    HOST_FETCH,
    HOST_FETCH_WAIT,
    HOST_LOAD,
    HOST_READ,
    HOST_DECIDE,
    HOST_APPEND,
    HOST_NEXT,
    HOST_WRITE,
    HOST_PATH,
    HOST_PATH_WAIT,
    HOST_PATH_LOAD,
    HOST_MOVE_READ,
    HOST_MOVE_WRITE,
    HOST_COMMIT,
    HOST_CLEAR,
    HOST_FINISH
  } host_state_e;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  host_state_e state_q;
  cmd_status_e status_q;
  opcode_e opcode_q;
  /* verilator lint_off UNUSEDSIGNAL */
  route_cmd_t cmd_q;  // the length is implied and the opcode held apart
  /* verilator lint_on UNUSEDSIGNAL */
  host_slot_t key_slot;
  logic [HostBucketW-1:0] key_bucket_q[HostWays];

  // search
  logic [SearchIndexW:0] head_q;  // next node to read
  logic [SearchIndexW:0] tail_q;  // next free node
  logic [ReadCountW-1:0] reads_q;  // bucket reads so far
  search_node_t node_q;  // node being read, later the node holding the destination
  logic [SearchIndexW-1:0] node_index_q;
  logic [SlotW:0] post_count_q;
  logic [SlotW:0] rsp_count_q;
  logic [SlotW:0] hash_count_q;
  logic [SlotW:0] append_pos_q;
  logic [HostSlotsPerBucket-1:0] slot_valid_q;
  logic [HostSlotsPerBucket-1:0] slot_match_q;
  logic [HostBucketW-1:0] alt_bucket_q[HostSlotsPerBucket];
  logic uncorr_q;

  // key's own buckets
  logic found_match_q;
  logic found_free_q;
  logic found_way_q;
  logic [SlotW-1:0] found_slot_q;

  // moves
  logic dest_way_q;
  logic [HostBucketW-1:0] dest_bucket_q;
  logic [SlotW-1:0] dest_slot_q;
  search_node_t parent_q;
  host_slot_t move_entry_q;
  logic [MoveLimitW-1:0] moves_q;  // moves made by this command
  logic [OutstandingW-1:0] outstanding_q;  // accepted and not yet performed

  logic rsp_hit;
  logic rsp_valid_q;  // response register, ahead of every compare and the hash
  logic rsp_uncorr_q;
  host_slot_t rsp_slot_q;
  logic perf_hit;
  logic req_free;
  logic req_accepted;
  logic slot_free_any;
  logic [SlotW-1:0] slot_free_first;
  logic slot_match_any;
  logic [SlotW-1:0] slot_match_first;
  logic node_full;
  logic expand;
  logic [HostSlotsPerBucket-1:0] child_new;
  host_slot_t rsp_slot;

  // node table
  logic node_rd_en;
  logic [SearchIndexW-1:0] node_rd_addr;
  search_node_t node_rd_data;
  logic node_wr_en;
  logic [SearchIndexW-1:0] node_wr_addr;
  search_node_t node_wr_data;

  // hash
  logic hash_valid_h0;
  family_e hash_family_h0;
  logic [VrfW-1:0] hash_vrf_h0;
  logic [AddrW-1:0] hash_addr_h0;
  logic hash_valid_h3;
  logic [HostBucketW-1:0] hash_bucket0_h3;
  logic [HostBucketW-1:0] hash_bucket1_h3;

  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_ROUTE) &&
      (state_q != HOST_IDLE);
  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_ROUTE) &&
      (state_q != HOST_IDLE);
  assign req_free = !host_fabric_req_valid || fabric_host_req_ready;
  assign req_accepted = host_fabric_req_valid && fabric_host_req_ready;
  assign rsp_slot = host_slot_t'(fabric_req_rsp.rdata[HostSlotW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else if (rsp_hit || rsp_valid_q) rsp_valid_q <= rsp_hit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_uncorr_q <= 1'b0;
    else if (rsp_hit) rsp_uncorr_q <= fabric_req_rsp.err_uncorr;
  end

  always_ff @(posedge clk) begin
    if (rsp_hit) rsp_slot_q <= rsp_slot;
  end

  always_comb begin
    key_slot = '0;
    key_slot.valid = 1'b1;
    key_slot.family = cmd_q.family;
    key_slot.vrf = cmd_q.vrf;
    key_slot.result = cmd_q.result;
    key_slot.addr = cmd_q.addr;
  end

  // ---------------------------------------------------------------------------
  // BUCKET SUMMARY
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_free_any = 1'b0;
    slot_free_first = '0;
    slot_match_any = 1'b0;
    slot_match_first = '0;
    for (int s = HostSlotsPerBucket - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        slot_free_any   = 1'b1;
        slot_free_first = SlotW'(s);
      end
      if (slot_match_q[s]) begin
        slot_match_any   = 1'b1;
        slot_match_first = SlotW'(s);
      end
    end
  end

  assign node_full = !slot_free_any;
  assign expand = (opcode_q == OP_ROUTE_ADD) && node_full && (node_q.depth < csr_host_move_limit);

  // A child is skipped when it is the node's own parent bucket or repeats an
  // earlier sibling, since its subtree is searched anyway.
  always_comb begin
    for (int s = 0; s < HostSlotsPerBucket; s++) begin
      child_new[s] = !(node_q.depth != '0 && alt_bucket_q[s] == node_q.parent_bucket);
      for (int t = 0; t < s; t++) begin
        if (alt_bucket_q[t] == alt_bucket_q[s]) child_new[s] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HOST_IDLE;
      status_q <= ST_OK;
      host_dispatch_done <= 1'b0;
      host_fabric_req_valid <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      reads_q <= '0;
      post_count_q <= '0;
      rsp_count_q <= '0;
      hash_count_q <= '0;
      append_pos_q <= '0;
      uncorr_q <= 1'b0;
      found_match_q <= 1'b0;
      found_free_q <= 1'b0;
      found_way_q <= 1'b0;
      found_slot_q <= '0;
      moves_q <= '0;
      host_csr_routes <= '0;
      host_csr_moves <= '0;
    end else begin
      host_dispatch_done <= 1'b0;
      if (req_accepted) host_fabric_req_valid <= 1'b0;
      unique case (state_q)
        HOST_IDLE: begin
          if (dispatch_host_start) begin
            status_q <= ST_OK;
            head_q <= '0;
            tail_q <= '0;
            reads_q <= '0;
            found_match_q <= 1'b0;
            found_free_q <= 1'b0;
            moves_q <= '0;
            state_q <= HOST_KEY_HASH;
          end
        end

        HOST_KEY_HASH: if (hash_valid_h3) state_q <= HOST_ROOT0;
        HOST_ROOT0: state_q <= HOST_ROOT1;

        HOST_ROOT1: begin
          tail_q  <= (SearchIndexW + 1)'(2);
          state_q <= HOST_FETCH;
        end

        // The node table answers two cycles after the read
        HOST_FETCH: state_q <= HOST_FETCH_WAIT;
        HOST_FETCH_WAIT: state_q <= HOST_LOAD;

        HOST_LOAD: begin
          head_q <= head_q + 1'b1;
          reads_q <= reads_q + 1'b1;
          post_count_q <= '0;
          rsp_count_q <= '0;
          hash_count_q <= '0;
          uncorr_q <= 1'b0;
          state_q <= HOST_READ;
        end

        HOST_READ: begin
          if (req_free && post_count_q != (SlotW + 1)'(HostSlotsPerBucket)) begin
            host_fabric_req_valid <= 1'b1;
            post_count_q <= post_count_q + 1'b1;
          end
          if (rsp_valid_q) begin
            rsp_count_q <= rsp_count_q + 1'b1;
            if (rsp_uncorr_q) uncorr_q <= 1'b1;
          end
          if (hash_valid_h3) hash_count_q <= hash_count_q + 1'b1;
          if (hash_count_q == (SlotW + 1)'(HostSlotsPerBucket)) state_q <= HOST_DECIDE;
        end

        HOST_DECIDE: begin
          append_pos_q <= '0;
          if (uncorr_q) begin
            status_q <= ST_ECC_ERROR;
            state_q  <= HOST_FINISH;
          end else if (node_q.depth == '0) begin
            // The key's own buckets: first match, else first free slot, way 0 first
            if (slot_match_any && !found_match_q) begin
              found_match_q <= 1'b1;
              found_way_q   <= node_q.way;
              found_slot_q  <= slot_match_first;
            end else if (slot_free_any && !found_free_q && !found_match_q) begin
              found_free_q <= 1'b1;
              found_way_q  <= node_q.way;
              found_slot_q <= slot_free_first;
            end
            if (node_index_q == '0) begin
              state_q <= expand ? HOST_APPEND : HOST_FETCH;
            end else if (found_match_q || slot_match_any) begin
              if (opcode_q == OP_ROUTE_ADD) begin
                status_q <= ST_EXISTS;
                state_q  <= HOST_FINISH;
              end else begin
                state_q <= HOST_WRITE;
              end
            end else if (opcode_q != OP_ROUTE_ADD) begin
              status_q <= ST_NOT_FOUND;
              state_q  <= HOST_FINISH;
            end else if (found_free_q || slot_free_any) begin
              state_q <= HOST_WRITE;
            end else begin
              state_q <= expand ? HOST_APPEND : HOST_NEXT;
            end
          end else if (slot_free_any) begin
            state_q <= HOST_PATH;
          end else begin
            state_q <= expand ? HOST_APPEND : HOST_NEXT;
          end
        end

        HOST_APPEND: begin
          if (slot_valid_q[append_pos_q[SlotW-1:0]] && child_new[append_pos_q[SlotW-1:0]] &&
              tail_q != (SearchIndexW + 1)'(SearchNodes)) begin
            tail_q <= tail_q + 1'b1;
          end
          append_pos_q <= append_pos_q + 1'b1;
          if (append_pos_q == (SlotW + 1)'(HostSlotsPerBucket - 1)) begin
            state_q <= (node_index_q == '0) ? HOST_FETCH : HOST_NEXT;
          end
        end

        HOST_NEXT: begin
          if (head_q == tail_q || reads_q >= ReadCountW'(csr_host_bucket_budget)) begin
            status_q <= ST_TABLE_FULL;
            state_q  <= HOST_FINISH;
          end else begin
            state_q <= HOST_FETCH;
          end
        end

        HOST_WRITE: begin
          if (req_free) begin
            host_fabric_req_valid <= 1'b1;
            state_q <= HOST_FINISH;
          end
        end

        // The request register is free before the parent is read, so the
        // parent word is used as soon as it arrives.
        HOST_PATH: if (req_free) state_q <= HOST_PATH_WAIT;
        HOST_PATH_WAIT: state_q <= HOST_PATH_LOAD;

        HOST_PATH_LOAD: begin
          host_fabric_req_valid <= 1'b1;
          state_q <= HOST_MOVE_READ;
        end

        HOST_MOVE_READ: begin
          if (rsp_valid_q) begin
            if (!rsp_uncorr_q) begin
              state_q <= HOST_MOVE_WRITE;
            end else if (moves_q != '0) begin
              status_q <= ST_ECC_ERROR;
              state_q  <= HOST_CLEAR;
            end else begin
              status_q <= ST_ECC_ERROR;
              state_q  <= HOST_FINISH;
            end
          end
        end

        HOST_MOVE_WRITE: begin
          if (req_free) begin
            host_fabric_req_valid <= 1'b1;
            moves_q <= moves_q + 1'b1;
            host_csr_moves <= host_csr_moves + 32'd1;
            state_q <= (parent_q.depth == '0) ? HOST_COMMIT : HOST_PATH;
          end
        end

        HOST_COMMIT, HOST_CLEAR: begin
          if (req_free) begin
            host_fabric_req_valid <= 1'b1;
            state_q <= HOST_FINISH;
          end
        end

        // Done waits until every access was performed and answered, so the
        // sequencer holds the last one before it builds the completion.
        HOST_FINISH: begin
          if (!host_fabric_req_valid && outstanding_q == '0 && !perf_hit) begin
            host_dispatch_done <= 1'b1;
            state_q <= HOST_IDLE;
            if (status_q == ST_OK && opcode_q == OP_ROUTE_ADD) begin
              host_csr_routes <= host_csr_routes + 32'd1;
            end
            if (status_q == ST_OK && opcode_q == OP_ROUTE_DEL) begin
              host_csr_routes <= host_csr_routes - 32'd1;
            end
          end
        end

        default: state_q <= HOST_IDLE;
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

  // ---------------------------------------------------------------------------
  // SEARCH STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_q <= OP_ROUTE_ADD;
      node_q <= '0;
      node_index_q <= '0;
      slot_valid_q <= '0;
      slot_match_q <= '0;
      for (int s = 0; s < HostSlotsPerBucket; s++) alt_bucket_q[s] <= '0;
      parent_q <= '0;
    end else begin
      if (state_q == HOST_IDLE && dispatch_host_start) opcode_q <= dispatch_host_cmd.opcode;

      if (state_q == HOST_LOAD) begin
        node_q <= node_rd_data;
        node_index_q <= SearchIndexW'(head_q);
      end
      // An IPv4 slot matches on address bits 31:0 alone, as a key does
      if (state_q == HOST_READ && rsp_valid_q) begin
        slot_valid_q[rsp_count_q[SlotW-1:0]] <= rsp_slot_q.valid;
        slot_match_q[rsp_count_q[SlotW-1:0]] <= rsp_slot_q.valid &&
            rsp_slot_q.family == cmd_q.family && rsp_slot_q.vrf == cmd_q.vrf &&
            rsp_slot_q.addr[Ipv4W-1:0] == cmd_q.addr[Ipv4W-1:0] &&
            (cmd_q.family == FAMILY_IPV4 ||
             rsp_slot_q.addr[AddrW-1:Ipv4W] == cmd_q.addr[AddrW-1:Ipv4W]);
      end
      if (state_q == HOST_READ && hash_valid_h3) begin
        alt_bucket_q[hash_count_q[SlotW-1:0]] <= node_q.way ? hash_bucket0_h3 : hash_bucket1_h3;
      end

      if (state_q == HOST_PATH_LOAD) parent_q <= node_rd_data;
      if (state_q == HOST_MOVE_WRITE && req_free) node_q <= parent_q;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == HOST_IDLE && dispatch_host_start) cmd_q <= dispatch_host_cmd;
    if (state_q == HOST_KEY_HASH && hash_valid_h3) begin
      key_bucket_q[0] <= hash_bucket0_h3;
      key_bucket_q[1] <= hash_bucket1_h3;
    end

    // The destination starts at the free slot and then follows each moved
    // entry's old slot back towards the key's bucket.
    if (state_q == HOST_DECIDE) begin
      dest_way_q <= node_q.way;
      dest_bucket_q <= node_q.bucket;
      dest_slot_q <= slot_free_first;
    end
    if (state_q == HOST_MOVE_READ && rsp_valid_q) move_entry_q <= rsp_slot_q;
    if (state_q == HOST_MOVE_WRITE && req_free) begin
      dest_way_q <= parent_q.way;
      dest_bucket_q <= parent_q.bucket;
      dest_slot_q <= node_q.parent_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (req_free) begin
      unique case (state_q)
        HOST_READ: begin
          host_fabric_req <= '0;
          host_fabric_req.requester <= REQ_ROUTE;
          host_fabric_req.mem <= host_slot_mem(
              HostSlotsPerBucket * 32'(node_q.way) + 32'(post_count_q[SlotW-1:0])
          );
          host_fabric_req.addr <= MaintAddrW'(node_q.bucket);
        end
        HOST_WRITE: begin
          host_fabric_req <= '0;
          host_fabric_req.requester <= REQ_ROUTE;
          host_fabric_req.write <= 1'b1;
          host_fabric_req.commit <= 1'b1;
          host_fabric_req.mem <= host_slot_mem(
              HostSlotsPerBucket * 32'(found_way_q) + 32'(found_slot_q)
          );
          host_fabric_req.addr <= MaintAddrW'(key_bucket_q[found_way_q]);
          if (opcode_q != OP_ROUTE_DEL) host_fabric_req.wdata <= MaintDataW'(key_slot);
        end
        HOST_PATH_LOAD: begin
          host_fabric_req <= '0;
          host_fabric_req.requester <= REQ_ROUTE;
          host_fabric_req.mem <= host_slot_mem(
              HostSlotsPerBucket * 32'(node_rd_data.way) + 32'(node_q.parent_slot)
          );
          host_fabric_req.addr <= MaintAddrW'(node_rd_data.bucket);
        end
        HOST_MOVE_WRITE, HOST_COMMIT, HOST_CLEAR: begin
          host_fabric_req <= '0;
          host_fabric_req.requester <= REQ_ROUTE;
          host_fabric_req.write <= 1'b1;
          host_fabric_req.commit <= state_q == HOST_COMMIT;
          host_fabric_req.mem <= host_slot_mem(
              HostSlotsPerBucket * 32'(dest_way_q) + 32'(dest_slot_q)
          );
          host_fabric_req.addr <= MaintAddrW'(dest_bucket_q);
          if (state_q == HOST_MOVE_WRITE) host_fabric_req.wdata <= MaintDataW'(move_entry_q);
          if (state_q == HOST_COMMIT) host_fabric_req.wdata <= MaintDataW'(key_slot);
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SEARCH NODES
  // ---------------------------------------------------------------------------
  always_comb begin
    node_wr_en   = 1'b0;
    node_wr_addr = SearchIndexW'(tail_q);
    node_wr_data = '0;
    unique case (state_q)
      HOST_ROOT0: begin
        node_wr_en = 1'b1;
        node_wr_addr = '0;
        node_wr_data.way = 1'b0;
        node_wr_data.bucket = key_bucket_q[0];
      end
      HOST_ROOT1: begin
        node_wr_en = 1'b1;
        node_wr_addr = SearchIndexW'(1);
        node_wr_data.way = 1'b1;
        node_wr_data.bucket = key_bucket_q[1];
      end
      HOST_APPEND: begin
        node_wr_en = slot_valid_q[append_pos_q[SlotW-1:0]] &&
            child_new[append_pos_q[SlotW-1:0]] && tail_q != (SearchIndexW + 1)'(SearchNodes);
        node_wr_data.way = !node_q.way;
        node_wr_data.bucket = alt_bucket_q[append_pos_q[SlotW-1:0]];
        node_wr_data.parent = node_index_q;
        node_wr_data.parent_slot = append_pos_q[SlotW-1:0];
        node_wr_data.parent_bucket = node_q.bucket;
        node_wr_data.depth = node_q.depth + 1'b1;
      end
      default: ;
    endcase
  end

  assign node_rd_en   = (state_q == HOST_FETCH) || (state_q == HOST_PATH);
  assign node_rd_addr = (state_q == HOST_PATH) ? node_q.parent : SearchIndexW'(head_q);

  uaru_sram_2p #(
      .Depth(SearchNodes),
      .Width($bits(search_node_t))
  ) u_nodes (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (node_rd_en),
      .rd_addr(node_rd_addr),
      .rd_data(node_rd_data),
      .wr_en  (node_wr_en),
      .wr_addr(node_wr_addr),
      .wr_data(node_wr_data)
  );

  // ---------------------------------------------------------------------------
  // HASH
  // ---------------------------------------------------------------------------
  // The key is hashed at the start, and every entry read by the search is
  // hashed from its own fields to find its other bucket.
  always_comb begin
    hash_valid_h0 = 1'b0;
    hash_family_h0 = cmd_q.family;
    hash_vrf_h0 = cmd_q.vrf;
    hash_addr_h0 = cmd_q.addr;
    if (state_q == HOST_READ && rsp_valid_q) begin
      hash_valid_h0 = 1'b1;
      hash_family_h0 = rsp_slot_q.family;
      hash_vrf_h0 = rsp_slot_q.vrf;
      hash_addr_h0 = rsp_slot_q.addr;
    end else if (state_q == HOST_IDLE) begin
      hash_valid_h0 = dispatch_host_start;
      hash_family_h0 = dispatch_host_cmd.family;
      hash_vrf_h0 = dispatch_host_cmd.vrf;
      hash_addr_h0 = dispatch_host_cmd.addr;
    end
  end

  uaru_host_hash u_hash (
      .clk                (clk),
      .rst_n              (rst_n),
      .key_hash_valid_h0  (hash_valid_h0),
      .key_hash_family_h0 (hash_family_h0),
      .key_hash_vrf_h0    (hash_vrf_h0),
      .key_hash_addr_h0   (hash_addr_h0),
      .hash_key_valid_h3  (hash_valid_h3),
      .hash_key_bucket0_h3(hash_bucket0_h3),
      .hash_key_bucket1_h3(hash_bucket1_h3)
  );

  assign host_dispatch_status = status_q;
  assign host_dispatch_busy   = state_q != HOST_IDLE;

endmodule
