// Background scrubber: reads every table word in turn and writes corrected words back.
module uaru_scrub
  import uaru_pkg::*;
#(
    parameter logic [63:0] MemMask = built_mem_mask()  // memory ids to walk
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // control
    input  logic                           csr_scrub_enable,
    input  logic        [            15:0] csr_scrub_interval,
    input  logic        [            15:0] csr_scrub_timer,
    input  logic                           fabric_init_done,
    input  logic                           host_scrub_cmd_busy,
    input  logic                           fabric_intake_queue_busy,
    // maintenance bus
    input  logic                           req_scrub_other_valid,     // another requester offers
    input  logic        [NumRequester-1:0] fabric_req_ready,
    output logic                           scrub_fabric_req_valid,
    output maint_req_t                     scrub_fabric_req,
    // Only the requester, valid and read result fields are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_perf_t                    fabric_req_perf,
    input  maint_rsp_t                     fabric_req_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // intake
    output logic                           scrub_intake_request,
    output logic                           scrub_intake_force,
    // status
    output logic        [            31:0] scrub_csr_position,
    output logic        [            31:0] scrub_csr_passes
);

  localparam int unsigned NumMemId = 2 ** MemIdW;
  localparam int unsigned WaitW = 16;

  function automatic int unsigned first_mem();
    for (int unsigned id = 0; id < NumMemId; id++) begin
      if (MemMask[id]) return id;
    end
    return 0;
  endfunction

  function automatic int unsigned last_mem();
    int unsigned last;
    last = 0;
    for (int unsigned id = 0; id < NumMemId; id++) begin
      if (MemMask[id]) last = id;
    end
    return last;
  endfunction

  // Next walked id after id, wrapping to the first
  function automatic int unsigned next_mem(input int unsigned id);
    for (int unsigned next = id + 1; next < NumMemId; next++) begin
      if (MemMask[next]) return next;
    end
    return first_mem();
  endfunction

  localparam logic [MemIdW-1:0] FirstMem = MemIdW'(first_mem());
  localparam logic [MemIdW-1:0] LastMem = MemIdW'(last_mem());

  if (MemMask == '0) begin : gen_bad_mask
    $error("uaru_scrub has no memory to walk");
  end

  // ---------------------------------------------------------------------------
  // MEMORY TABLES
  // ---------------------------------------------------------------------------
  logic [    MemIdW-1:0] next_mem_of   [NumMemId];
  logic [MaintAddrW-1:0] last_addr_of  [NumMemId];
  logic [  NumMemId-1:0] write_back_of;

  for (genvar id = 0; id < NumMemId; id++) begin : gen_mem_table
    localparam int unsigned Depth = mem_depth(mem_id_e'(id));

    assign next_mem_of[id]   = MemIdW'(next_mem(id));
    assign last_addr_of[id]  = (Depth == 0) ? '0 : MaintAddrW'(Depth - 1);

    // Counter words are written back by the statistics unit, and the
    // long-prefix array repairs itself from its golden copy.
    assign write_back_of[id] = !mem_is_counter(mem_id_e'(id)) && (id != int'(MEM_LP_ARRAY));
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SCRUB_IDLE,
    SCRUB_READ_OFFER,
    SCRUB_READ_WAIT,
    SCRUB_WRITE_CHECK,
    SCRUB_WRITE_OFFER,
    SCRUB_WRITE_WAIT
  } scrub_state_e;

  scrub_state_e                  state_q;
  logic         [    MemIdW-1:0] position_mem_q;
  logic         [MaintAddrW-1:0] position_addr_q;
  logic         [          31:0] passes_q;
  logic         [          15:0] interval_count_q;
  logic         [     WaitW-1:0] wait_count_q;
  logic                          forced_q;
  logic                          perf_seen_q;
  logic                          rsp_seen_q;
  logic                          rsp_corrected_q;
  logic                          other_posted_q;
  logic         [MaintDataW-1:0] write_data_q;

  logic                          perf_hit;
  logic                          rsp_hit;
  logic                          other_post;
  logic                          bus_free;
  logic                          interval_done;
  logic                          read_go;
  logic                          write_go;
  logic                          write_drop;
  logic                          read_finished;
  logic                          read_needs_rsp;
  logic                          advance;
  logic                          waiting;
  logic                          force_now;

  assign perf_hit = fabric_req_perf.valid && (fabric_req_perf.requester == REQ_SCRUB);
  // A late response for an earlier word is told apart by its address
  assign rsp_hit = fabric_req_rsp.valid && (fabric_req_rsp.requester == REQ_SCRUB) &&
      (fabric_req_rsp.mem == mem_id_e'(position_mem_q)) && (fabric_req_rsp.addr == position_addr_q);

  // OFFER RULE
  // An offer is made only when the queue is empty and no other requester
  // offers in the same cycle, so it is taken at once. A scrub access is then
  // never queued behind another access, and a write-back is posted before any
  // access that a later command makes. The offer states only keep the
  // handshake legal should that ever fail.
  logic [NumRequester-1:0] other_mask;

  always_comb begin
    other_mask = '1;
    other_mask[REQ_SCRUB] = 1'b0;
  end

  assign other_post = |(fabric_req_ready & other_mask);
  assign bus_free = !host_scrub_cmd_busy && !fabric_intake_queue_busy && !req_scrub_other_valid;

  assign interval_done = interval_count_q >= csr_scrub_interval;
  assign read_go = (state_q == SCRUB_IDLE) && csr_scrub_enable && fabric_init_done &&
      interval_done && bus_free;

  // WRITE-BACK RULE
  // Any access posted by another requester since the read was posted may
  // have written the word, so the write-back is dropped. The next pass
  // finds the word again.
  assign write_drop = (state_q == SCRUB_WRITE_CHECK) && (other_posted_q || !csr_scrub_enable);
  assign write_go = (state_q == SCRUB_WRITE_CHECK) && !write_drop && bus_free;

  // READ COMPLETION
  assign read_needs_rsp = !mem_is_counter(mem_id_e'(position_mem_q));
  assign read_finished = (state_q == SCRUB_READ_WAIT) && (perf_seen_q || perf_hit) &&
      (rsp_seen_q || rsp_hit || !read_needs_rsp);

  logic read_corrected;
  logic write_back;

  assign read_corrected = rsp_hit ? (fabric_req_rsp.err_corr && !fabric_req_rsp.err_uncorr) :
      rsp_corrected_q;
  assign write_back = read_corrected && read_needs_rsp && write_back_of[position_mem_q] &&
      !other_posted_q && !other_post;

  assign advance = (read_finished && !write_back) || write_drop ||
      ((state_q == SCRUB_WRITE_WAIT) && perf_hit);

  logic scrub_ready;

  assign scrub_ready = fabric_req_ready[REQ_SCRUB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCRUB_IDLE;
    end else begin
      unique case (state_q)
        SCRUB_IDLE: if (read_go) state_q <= scrub_ready ? SCRUB_READ_WAIT : SCRUB_READ_OFFER;
        SCRUB_READ_OFFER: if (scrub_ready) state_q <= SCRUB_READ_WAIT;
        SCRUB_READ_WAIT: begin
          if (read_finished) state_q <= write_back ? SCRUB_WRITE_CHECK : SCRUB_IDLE;
        end
        SCRUB_WRITE_CHECK: begin
          if (write_drop) state_q <= SCRUB_IDLE;
          else if (write_go) state_q <= scrub_ready ? SCRUB_WRITE_WAIT : SCRUB_WRITE_OFFER;
        end
        SCRUB_WRITE_OFFER: if (scrub_ready) state_q <= SCRUB_WRITE_WAIT;
        SCRUB_WRITE_WAIT: if (perf_hit) state_q <= SCRUB_IDLE;
        default: state_q <= SCRUB_IDLE;
      endcase
    end
  end

  // ACCESS TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_seen_q <= 1'b0;
      rsp_seen_q <= 1'b0;
      rsp_corrected_q <= 1'b0;
    end else if (read_go || perf_hit || rsp_hit) begin
      perf_seen_q <= !read_go && (perf_seen_q || perf_hit);
      rsp_seen_q  <= !read_go && (rsp_seen_q || rsp_hit);
      if (read_go) rsp_corrected_q <= 1'b0;
      else if (rsp_hit) rsp_corrected_q <= fabric_req_rsp.err_corr && !fabric_req_rsp.err_uncorr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_posted_q <= 1'b0;
    end else if (read_go || other_post) begin
      other_posted_q <= !read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_hit) write_data_q <= fabric_req_rsp.rdata;
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  always_comb begin
    scrub_fabric_req = '0;
    scrub_fabric_req.requester = REQ_SCRUB;
    scrub_fabric_req.mem = mem_id_e'(position_mem_q);
    scrub_fabric_req.addr = position_addr_q;
    scrub_fabric_req.write = (state_q == SCRUB_WRITE_CHECK) || (state_q == SCRUB_WRITE_OFFER);
    scrub_fabric_req.wdata = write_data_q;
  end

  assign scrub_fabric_req_valid = read_go || write_go || (state_q == SCRUB_READ_OFFER) ||
      (state_q == SCRUB_WRITE_OFFER);

  // ---------------------------------------------------------------------------
  // POSITION AND PASSES
  // ---------------------------------------------------------------------------
  logic at_last_addr;
  logic pass_done;

  assign at_last_addr = position_addr_q == last_addr_of[position_mem_q];
  assign pass_done = at_last_addr && (position_mem_q == LastMem);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_mem_q  <= FirstMem;
      position_addr_q <= '0;
    end else if (advance) begin
      position_mem_q  <= at_last_addr ? next_mem_of[position_mem_q] : position_mem_q;
      position_addr_q <= at_last_addr ? '0 : position_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) passes_q <= '0;
    else if (advance && pass_done) passes_q <= passes_q + 1'b1;
  end

  assign scrub_csr_position = {2'b00, position_mem_q, position_addr_q};
  assign scrub_csr_passes   = passes_q;

  // ---------------------------------------------------------------------------
  // RATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count_q <= '0;
    end else if (read_go || !interval_done) begin
      interval_count_q <= read_go ? 16'd1 : interval_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BUBBLE REQUEST AND STARVATION TIMER
  // ---------------------------------------------------------------------------
  // One forced bubble per access is enough, because that bubble finds the
  // access at the head of an otherwise empty queue.
  assign waiting = ((state_q == SCRUB_READ_WAIT) && !perf_seen_q) || (state_q == SCRUB_WRITE_WAIT);
  assign force_now = waiting && !forced_q && (csr_scrub_timer != '0) &&
      (wait_count_q >= csr_scrub_timer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
      forced_q <= 1'b0;
    end else if (read_go || write_go || waiting) begin
      wait_count_q <= (read_go || write_go) ? WaitW'(1) :
          ((wait_count_q == '1) ? wait_count_q : wait_count_q + 1'b1);
      forced_q <= !(read_go || write_go) && (forced_q || force_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_intake_force <= 1'b0;
    else if (force_now || scrub_intake_force) scrub_intake_force <= force_now;
  end

  assign scrub_intake_request = waiting;

endmodule
